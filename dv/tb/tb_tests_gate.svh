// GATE-LEVEL JOB MIX
// Encodes, bit-flipping decodes and min-sum decodes of one 512 B sector and one full sector
// each, on one slot. The run is kept short for the synthesized netlist, so only slot 1 is
// loaded and the min-sum decodes are drawn to correct in few iterations.
task automatic test_gate_mix();
  sqe_t jobs[$];
  do_reset();
  reg_expect(REG_VERSION, '1, VERSION_VALUE, "version");
  slot_load_default(1);
  slot_enable(1);
  rings_setup(16, 16);
  engine_enable();
  memory_profile(40, 80, 80);

  // short sectors
  jobs.push_back(make_encode(1, 0, 0, 0));
  jobs.push_back(draw_job(1, 0, 0, 0, 0, 0, 1, SIGMA_BF, 0, int'(ST_OK), 1, 8));
  jobs.push_back(draw_job(1, 0, 0, 0, 1, 1, 1, SIGMA_HARD, 1, int'(ST_OK), 2, 8));

  // full sectors, the min-sum one soft from five reads
  jobs.push_back(make_encode(1, 7, 8, 0));
  jobs.push_back(draw_job(1, 7, 8, 0, 0, 0, 1, SIGMA_BF, 0, int'(ST_OK), 1, 8));
  jobs.push_back(draw_job(1, 7, 8, 0, 2, 2, 5, SIGMA_SOFT, 2, int'(ST_OK), 2, 8));

  foreach (jobs[i]) submit(jobs[i]);
  finish_checks();

  if (status_count[int'(ST_OK)] != jobs.size())
    fail($sformatf("%0d of %0d jobs completed OK", status_count[int'(ST_OK)], jobs.size()));
  if (stage_count[0] != 2 || stage_count[1] != 1 || stage_count[2] != 1)
    fail($sformatf("decodes ended at stages 0, 1, 2: %0d %0d %0d, expected 2 1 1", stage_count[0],
                   stage_count[1], stage_count[2]));
  $display("tb: gate mix done at cycle %0d", cycle);
endtask
