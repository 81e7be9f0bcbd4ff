// Tests of the monitor unit

  string mon_test_names[] = '{""};
