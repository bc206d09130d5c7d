  task automatic test_xor_stripe();
    fail("test_xor_stripe is not written yet");
  endtask

  task automatic test_xor_mismatch();
    fail("test_xor_mismatch is not written yet");
  endtask

  task automatic test_xor_sizes();
    fail("test_xor_sizes is not written yet");
  endtask

  task automatic test_xor_errors();
    fail("test_xor_errors is not written yet");
  endtask

  task automatic test_xor_abort();
    fail("test_xor_abort is not written yet");
  endtask

  task automatic test_xor_bad();
    fail("test_xor_bad is not written yet");
  endtask

