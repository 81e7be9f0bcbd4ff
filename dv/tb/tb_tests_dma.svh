// Tests of the doorbell port

  string dma_test_names[] = '{""};
