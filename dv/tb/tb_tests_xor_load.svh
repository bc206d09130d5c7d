  task automatic test_xor_reorder();
    fail("test_xor_reorder is not written yet");
  endtask

  task automatic test_ms_wait();
    fail("test_ms_wait is not written yet");
  endtask

  task automatic test_xor_random();
    fail("test_xor_random is not written yet");
  endtask

  task automatic test_xor_reset();
    fail("test_xor_reset is not written yet");
  endtask

