// Tests of the object engine and waiter pool

  string obj_test_names[] = '{""};
