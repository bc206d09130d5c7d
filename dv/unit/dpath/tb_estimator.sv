// Estimator against a reference of the estimate record rules, directed and random.
module tb_estimator;
  import dgn_pkg::*;

  localparam int unsigned TIMEOUT = 2000;

  logic clk;
  logic rst_n;
  int   cycle = 0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end
  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic                                image_valid;
  logic                                image_ready;
  logic            [       NIMG_W-1:0] image_idx;
  logic                                image_last;
  logic                                image_drop;
  logic            [SYND_WEIGHT_W-1:0] image_weight;
  logic            [   EST_ONES_W-1:0] image_ones;
  logic            [         MB_W-1:0] mb;
  dgn_geom_t                           geom;
  logic                                record_valid;
  dgn_est_record_t                     record;
  logic                                record_ready;

  dgn_estimator u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .image_valid_i (image_valid),
      .image_ready_o (image_ready),
      .image_idx_i   (image_idx),
      .image_last_i  (image_last),
      .image_drop_i  (image_drop),
      .image_weight_i(image_weight),
      .image_ones_i  (image_ones),
      .mb_i          (mb),
      .geom_i        (geom),
      .record_valid_o(record_valid),
      .record_o      (record),
      .record_ready_i(record_ready)
  );

  `include "tb_est_ref.svh"

  int errors;
  int records;
  int image_gap;  // percent of cycles with no image offered
  int ready_gap;  // percent of cycles with the record not taken
  int seen_edge_lo, seen_edge_hi, seen_few, seen_tie, seen_up, seen_down, seen_none, seen_four;

  // DRIVER
  task automatic run(est_job_t job, string what);
    dgn_est_record_t want;
    int start;
    want = est_expected(job);
    for (int k = 0; k < job.nimg; k++) begin
      while ($urandom_range(99) < image_gap) @(negedge clk);
      image_valid  = 1'b1;
      image_idx    = NIMG_W'(k);
      image_last   = k == job.nimg - 1;
      image_drop   = job.drop && k == job.nimg - 1;
      image_weight = SYND_WEIGHT_W'(job.weight[k]);
      image_ones   = EST_ONES_W'(job.ones[k]);
      mb           = MB_W'(job.mb);
      geom         = job.geom;
      @(posedge clk);
      while (!image_ready) @(posedge clk);
      @(negedge clk);
      image_valid  = 1'b0;
      image_idx    = 'x;
      image_last   = 'x;
      image_drop   = 'x;
      image_weight = 'x;
      image_ones   = 'x;
      mb           = 'x;
      geom         = 'x;
    end
    if (job.drop) begin
      repeat (8) begin
        @(negedge clk);
        if (record_valid) begin
          $error("%s: record offered after a dropped estimate", what);
          errors++;
        end
      end
      if (!image_ready) begin
        $error("%s: not ready after a dropped estimate", what);
        errors++;
      end
      return;
    end
    start = cycle;
    while (!record_valid && cycle - start < TIMEOUT) begin
      if (image_ready) begin
        $error("%s: ready for images before the record", what);
        errors++;
        break;
      end
      @(negedge clk);
    end
    while ($urandom_range(99) < ready_gap) @(negedge clk);
    if (!record_valid) begin
      $error("%s: no record", what);
      errors++;
      return;
    end
    if (record !== want) begin
      $error("%s: record %h, want %h", what, record, want);
      $display(
          "  got  first %0d last %0d lo %0b hi %0b few %0b count %0d part %b offset %0d least %0d stored %0d",
          record.first, record.last, record.edge_lo, record.edge_hi, record.few, record.count,
          record.part, $signed(record.offset), record.least, record.stored);
      $display(
          "  want first %0d last %0d lo %0b hi %0b few %0b count %0d part %b offset %0d least %0d stored %0d",
          want.first, want.last, want.edge_lo, want.edge_hi, want.few, want.count, want.part,
          $signed(want.offset), want.least, want.stored);
      errors++;
    end
    seen_edge_lo += want.edge_lo;
    seen_edge_hi += want.edge_hi;
    seen_few += want.few && want.count != 0;
    seen_tie += want.last > want.first;
    seen_up += $signed(want.offset) > 0;
    seen_down += $signed(want.offset) < 0;
    seen_four += $signed(want.offset) == 4 || $signed(want.offset) == -4;
    seen_none += want.count == 0;
    record_ready = 1'b1;
    @(negedge clk);
    record_ready = 1'b0;
    records++;
  endtask

  // Every image in the ones band, weights given
  function automatic est_job_t in_band(int nimg, int w0, int w1, int w2, int w3, int w4);
    est_job_t job;
    int w[IMAGES_MAX];
    w = '{w0, w1, w2, w3, w4};
    job.nimg = nimg;
    job.mb = 16;
    job.geom = '{size: 3'd7, mq: 4'd8, pq: 6'd16};
    job.drop = 1'b0;
    for (int k = 0; k < IMAGES_MAX; k++) begin
      job.weight[k] = (k < nimg) ? w[k] : 0;
      job.ones[k]   = (k < nimg) ? est_stored_bits(job) / 2 : 0;
    end
    return job;
  endfunction


  initial begin
    est_job_t job;
    errors = 0;
    records = 0;
    image_gap = 0;
    ready_gap = 0;
    seen_edge_lo = 0;
    seen_edge_hi = 0;
    seen_few = 0;
    seen_tie = 0;
    seen_up = 0;
    seen_down = 0;
    seen_four = 0;
    seen_none = 0;
    image_valid = 1'b0;
    record_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Clean reads with equal weights
    run(in_band(5, 0, 0, 0, 0, 0), "flat");
    run(in_band(5, 9, 3, 0, 0, 0), "run to the top");
    run(in_band(1, 40, 0, 0, 0, 0), "one image");

    // An almost all-zero read must not win
    job = in_band(5, 500, 200, 100, 300, 0);
    job.ones[4] = 20;
    run(job, "ones band");
    job = in_band(5, 500, 200, 100, 300, 700);
    job.ones[0] = 0;
    job.ones[1] = 0;
    job.ones[2] = 0;
    job.ones[3] = 0;
    job.ones[4] = 0;
    run(job, "none in band");

    // Weight limit at 112 MB
    job = in_band(3, 112 * 16, 112 * 16 - 1, 112 * 16, 0, 0);
    run(job, "weight limit");

    // Parabola, both signs, and the halfway points of the rounding
    run(in_band(3, 300, 100, 200, 0, 0), "parabola up");
    run(in_band(3, 200, 100, 300, 0, 0), "parabola down");
    run(in_band(5, 900, 400, 209, 207, 900), "parabola edge");
    for (int k = 0; k < 4; k++) begin
      automatic int x[4] = '{9, 11, 13, 15};
      automatic int y[4] = '{7, 5, 3, 1};
      run(in_band(4, 100 + x[k], 100, 100 + y[k], 900, 0), $sformatf("halfway up %0d", k));
      run(in_band(5, 900, 50 + y[k], 50, 50 + x[k], 900), $sformatf("halfway down %0d", k));
      run(in_band(3, 100 + x[k] + 1, 100, 100 + y[k], 0, 0), $sformatf("past halfway %0d", k));
    end
    run(in_band(3, 112 * 16 - 1, 0, 1, 0, 0), "largest offset");

    // Ties and gaps
    run(in_band(5, 50, 20, 20, 90, 20), "tie run");
    run(in_band(5, 20, 70, 20, 20, 60), "first of equal runs");
    job = in_band(5, 90, 30, 10, 30, 90);
    job.ones[1] = 0;
    run(job, "gap below");
    job = in_band(5, 90, 30, 10, 30, 90);
    job.ones[3] = 0;
    run(job, "gap above");

    // Dropped jobs between records
    job = in_band(4, 90, 30, 10, 30, 0);
    job.drop = 1'b1;
    run(job, "dropped");
    run(in_band(2, 90, 30, 0, 0, 0), "after a drop");

    // Random jobs, back to back and with gaps
    for (int i = 0; i < 3000; i++) begin
      image_gap = (i % 3) * 30;
      ready_gap = (i % 4) * 25;
      run(est_random_job(), $sformatf("random %0d", i));
    end

    if (seen_edge_lo == 0 || seen_edge_hi == 0 || seen_few == 0 || seen_tie == 0 ||
        seen_up == 0 || seen_down == 0 || seen_none == 0 || seen_four == 0) begin
      $error("cases not reached: lo %0d hi %0d few %0d tie %0d up %0d down %0d none %0d four %0d",
             seen_edge_lo, seen_edge_hi, seen_few, seen_tie, seen_up, seen_down, seen_none,
             seen_four);
      errors++;
    end
    $display(
        "tb_estimator: %0d records, lo %0d hi %0d few %0d tie %0d up %0d down %0d none %0d four %0d",
        records, seen_edge_lo, seen_edge_hi, seen_few, seen_tie, seen_up, seen_down, seen_none,
        seen_four);
    $display("tb_estimator: %0d errors", errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule
