.. Written by doc/ecc_matrix.py, which is the source of this table.

========  ========  ========  ========  ========  ========  ========  ========
Data bit  Column    Data bit  Column    Data bit  Column    Data bit  Column
========  ========  ========  ========  ========  ========  ========  ========
0         00000111  1         00001011  2         00001101  3         00001110
4         00010011  5         00010101  6         00010110  7         00011001
8         00011010  9         00011100  10        00100011  11        00100101
12        00100110  13        00101001  14        00101010  15        00101100
16        00110001  17        00110010  18        00110100  19        00111000
20        01000011  21        01000101  22        01000110  23        01001001
24        01001010  25        01001100  26        01010001  27        01010010
28        01010100  29        01011000  30        01100001  31        01100010
32        01100100  33        01101000  34        01110000  35        10000011
36        10000101  37        10000110  38        10001001  39        10001010
40        10001100  41        10010001  42        10010010  43        10010100
44        10011000  45        10100001  46        10100010  47        10100100
48        10101000  49        10110000  50        11000001  51        11000010
52        11000100  53        11001000  54        11010000  55        11100000
56        00011111  57        00101111  58        00110111  59        00111011
60        00111101  61        00111110  62        01001111  63        01010111
64        01011011  65        01011101  66        01011110  67        01100111
68        01101011  69        01101101  70        01101110  71        01110011
72        01110101  73        01110110  74        01111001  75        01111010
76        01111100  77        10001111  78        10010111  79        10011011
80        10011101  81        10011110  82        10100111  83        10101011
84        10101101  85        10101110  86        10110011  87        10110101
88        10110110  89        10111001  90        10111010  91        10111100
92        11000111  93        11001011  94        11001101  95        11001110
96        11010011  97        11010101  98        11010110  99        11011001
100       11011010  101       11011100  102       11100011  103       11100101
104       11100110  105       11101001  106       11101010  107       11101100
108       11110001  109       11110010  110       11110100  111       11111000
112       11110111  113       11111011  114       11111101  115       11111110
========  ========  ========  ========  ========  ========  ========  ========

A column is written with check bit 7 on the left. Counted by rows,
check bits 0 to 3 each cover 59, and check bits 4 to 7 each cover 60 data bits.
