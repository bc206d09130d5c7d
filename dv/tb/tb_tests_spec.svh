// REGISTER RULES OF THE INTERFACE SPECIFICATION
// Expected values come from the register map and the reference model, never from the block.

// Write that must fail with PSLVERR and leave the register as it was
task automatic spec_write_refused(input logic [15:0] addr, input logic [31:0] data,
                                  input logic [3:0] strb, input string what);
  logic [31:0] old_value;
  logic [31:0] unused;
  bit err;
  reg_read(addr, old_value);
  apb_access(1'b1, addr, data, strb, unused, err);
  if (!err)
    fail($sformatf("%s: write %h with strobes %h to %h did not fail", what, data, strb, addr));
  reg_expect(addr, '1, old_value, $sformatf("%s: register after the refused write", what));
endtask

// Misaligned address: the read fails and returns 0, the write fails
task automatic spec_misaligned(input logic [15:0] addr, input logic [15:0] aligned);
  logic [31:0] data;
  logic [31:0] old_value;
  bit err;
  apb_access(1'b0, addr, '0, 4'h0, data, err);
  if (!err || data != 0)
    fail($sformatf("read of misaligned %h: PSLVERR %0d, data %h", addr, err, data));
  reg_read(aligned, old_value);
  apb_access(1'b1, addr, ~old_value, 4'hF, data, err);
  if (!err) fail($sformatf("write to misaligned %h did not fail", addr));
  reg_expect(aligned, '1, old_value, $sformatf("register %h after a write to %h", aligned, addr));
endtask

// Mapped read that must succeed with the given value
task automatic spec_read_value(input logic [15:0] addr, input logic [31:0] value,
                               input string what);
  logic [31:0] data;
  bit err;
  apb_access(1'b0, addr, '0, 4'h0, data, err);
  if (err || data != value)
    fail($sformatf(
         "%s: read of %h gives PSLVERR %0d, data %h, expected %h", what, addr, err, data, value));
endtask

// Unlisted bits read 0 and ignore writes
task automatic spec_write_mask(input logic [15:0] addr, input logic [31:0] data,
                               input logic [31:0] mask, input string what);
  reg_write(addr, data);
  reg_expect(addr, '1, data & mask, what);
endtask

// irq_o reaches a level within a number of cycles
task automatic spec_irq_within(input bit level, input int cycles, input string what);
  int n = 0;
  while (irq != level && n < cycles) begin
    @(posedge clk_i);
    n++;
  end
  if (irq != level) fail($sformatf("%s: irq_o stays %0d for %0d cycles", what, irq, cycles));
endtask

// irq_o holds a level for a number of cycles
task automatic spec_irq_holds(input bit level, input int cycles, input string what);
  for (int n = 0; n < cycles; n++) begin
    @(posedge clk_i);
    if (irq != level) begin
      fail($sformatf("%s: irq_o is %0d after %0d cycles", what, irq, n));
      break;
    end
  end
endtask

// Nothing is fetched or completed for a while
task automatic spec_no_progress(input logic [31:0] head, input string what);
  int earlier = completed;
  repeat (400) @(posedge clk_i);
  reg_expect(REG_SQ_HEAD, 32'hFFF, head, what);
  if (completed != earlier)
    fail($sformatf("%s: %0d completions arrived", what, completed - earlier));
endtask

// Bad entry placed in the ring without the model, so a fetch of it shows as an unknown CID
task automatic spec_stray_entry(int index);
  sqe_t e = make_decode(0, 0, 0, 0, 0, IMG_CLEAN);
  e.opcode = 0;
  e.cid = new_cid();
  sqe_pack(e);
  mem_put_sqe(sq_base + 64 * index);
endtask

task automatic test_spec();
  logic [31:0] data;
  logic [31:0] saved;
  logic [31:0] status;
  sqe_t e;
  standard_setup();
  memory_profile(40, 80, 80);

  // INTERRUPT CAUSES, CLEAR AND ENABLE
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_IRQ_CLEAR, 32'h1F);
  reg_expect(REG_IRQ_STATUS, '1, 32'h0, "IRQ_STATUS after clearing every cause");
  submit(make_decode(1, 3, 2, 0, BER_1E3));
  wait_all();
  wait_tags_free();
  reg_expect(REG_IRQ_STATUS, 32'h1F, 32'h01, "IRQ CPL after a completion");
  abort_write(16'hFACE);
  abort_wait_decided(status);
  if (!status[ABORT_NOT_FOUND_BIT]) fail($sformatf("abort of an unused CID: status %h", status));
  reg_expect(REG_IRQ_STATUS, 32'h1F, 32'h09, "IRQ ABORT after a decided abort");
  spec_irq_holds(1'b0, 20, "causes set, none enabled");
  reg_write(REG_IRQ_ENABLE, 32'h08);
  spec_irq_within(1'b1, 1, "ABORT enabled");
  reg_write(REG_IRQ_ENABLE, 32'h01);
  spec_irq_holds(1'b1, 4, "CPL enabled");
  reg_write(REG_IRQ_CLEAR, 32'h01);
  spec_irq_within(1'b0, 1, "CPL cleared");
  reg_expect(REG_IRQ_STATUS, 32'h1F, 32'h08, "IRQ_CLEAR clears only the bits written");
  spec_irq_holds(1'b0, 8, "CPL cleared");
  reg_expect(REG_IRQ_ENABLE, '1, 32'h01, "IRQ_ENABLE");
  reg_write(REG_IRQ_ENABLE, 32'h0);

  // ACCESS RULES
  // read-only registers, each holding a value that a write could disturb
  spec_write_refused(REG_VERSION, ~VERSION_VALUE, 4'hF, "VERSION");
  spec_write_refused(REG_STATUS, 32'hFFFF_FFFE, 4'hF, "STATUS");
  spec_write_refused(REG_IRQ_STATUS, 32'h0, 4'hF, "IRQ_STATUS");
  spec_write_refused(REG_IRQ_STATUS, 32'h1F, 4'hF, "IRQ_STATUS");
  spec_write_refused(REG_SQ_HEAD, 32'h5, 4'hF, "SQ_HEAD");
  spec_write_refused(REG_CQ_TAIL, 32'h0, 4'hF, "CQ_TAIL");
  spec_write_refused(REG_ABORT_STATUS, 32'h0, 4'hF, "ABORT_STATUS");
  spec_write_refused(REG_SLOT_STATUS0 + 16'h4, 32'h0, 4'hF, "SLOT_STATUS1");
  spec_write_refused(REG_STAT_DECODES, 32'h0, 4'hF, "STAT_DECODES");
  spec_write_refused(REG_STAT_ITERS, 32'h0, 4'hF, "STAT_ITERS");
  spec_write_refused(REG_ERR_COUNT, 32'h7, 4'hF, "ERR_COUNT");
  spec_write_refused(REG_ERR_INFO, 32'h1FF, 4'hF, "ERR_INFO");
  reg_expect(REG_IRQ_STATUS, 32'h1F, 32'h08, "IRQ_STATUS after refused writes");

  // strobes other than all four
  spec_write_refused(REG_IRQ_ENABLE, 32'h1F, 4'h1, "IRQ_ENABLE with partial strobes");
  spec_write_refused(REG_BF_ITER_CAP, 32'd5, 4'h1, "BF_ITER_CAP with partial strobes");
  spec_write_refused(REG_BF_SCHED0 + 16'h8, 32'h0, 4'h0, "BF_SCHED2 with no strobes");
  spec_write_refused(REG_IRQ_CLEAR, 32'h1F, 4'h7, "IRQ_CLEAR with partial strobes");
  reg_expect(REG_IRQ_STATUS, 32'h1F, 32'h08, "IRQ_STATUS after a refused IRQ_CLEAR");

  // misaligned addresses
  spec_misaligned(REG_VERSION + 16'h1, REG_VERSION);
  spec_misaligned(REG_IRQ_ENABLE + 16'h2, REG_IRQ_ENABLE);
  spec_misaligned(REG_BF_ITER_CAP + 16'h3, REG_BF_ITER_CAP);

  // write-only registers and write-one fields read 0
  spec_read_value(REG_VERSION, 32'h0001_0003, "VERSION, release 1.3 with MAJOR 1 and MINOR 3");
  spec_read_value(REG_IRQ_CLEAR, 32'h0, "IRQ_CLEAR");
  spec_read_value(REG_ABORT_CID, 32'h0, "ABORT_CID after an abort");
  reg_write(REG_CTRL, 32'h3);  // RESUME while not halted has no effect
  reg_expect(REG_CTRL, '1, 32'h1, "CTRL after RESUME while not halted");
  reg_expect(REG_STATUS, 32'h7, 32'h5, "STATUS after RESUME while not halted");
  stat_clear();
  reg_expect(REG_CTRL, '1, 32'h1, "CTRL after STAT_CLR");
  reg_expect(REG_STAT_DECODES, '1, 32'h0, "STAT_DECODES after STAT_CLR");
  reg_write(REG_IRQ_CLEAR, 32'h08);
  reg_expect(REG_IRQ_STATUS, 32'h1F, 32'h00, "IRQ ABORT cleared");

  // RING REGISTERS LOCKED WHILE ENABLED
  spec_write_refused(REG_SQ_BASE_LO, 32'(sq_base) ^ 32'h0001_0000, 4'hF,
                     "SQ_BASE_LO while enabled");
  spec_write_refused(REG_SQ_BASE_HI, 32'h1, 4'hF, "SQ_BASE_HI while enabled");
  spec_write_refused(REG_SQ_SIZE, 32'd15, 4'hF, "SQ_SIZE while enabled");
  spec_write_refused(REG_CQ_BASE_LO, 32'(cq_base) ^ 32'h0001_0000, 4'hF,
                     "CQ_BASE_LO while enabled");
  spec_write_refused(REG_CQ_BASE_HI, 32'h1, 4'hF, "CQ_BASE_HI while enabled");
  spec_write_refused(REG_CQ_SIZE, 32'd15, 4'hF, "CQ_SIZE while enabled");
  submit(make_encode(0, 1, 0, 0));
  submit(make_decode(2, 2, 1, 4, BER_1E3));
  wait_all();

  // CODE SLOTS
  // slot 3 is filled with zeros and keeps SLOT_CFG 0, so its check walks every column and
  // fails with ERR 1, and still raises SLOT
  for (int i = 0; i < 4 * KB; i++) reg_write(REG_CT_WINDOW + 16'h3000 + 16'(4 * i), 32'h0);
  reg_expect(REG_SLOT_CTRL0 + 16'h4, '1, 32'h1, "SLOT_CTRL1 reads ENABLED");
  reg_expect(REG_SLOT_CTRL0 + 16'hC, '1, 32'h0, "SLOT_CTRL3 reads ENABLED");
  reg_write(REG_IRQ_CLEAR, 32'h10);
  reg_read(REG_CT_WINDOW + 16'h3000 + 16'd40, saved);
  reg_write(REG_SLOT_CTRL0 + 16'hC, 32'h1);
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h7, 32'h2, "slot 3 checking");
  reg_write(REG_SLOT_CTRL0 + 16'hC, 32'h1, 1);
  reg_write(REG_CT_WINDOW + 16'h3000 + 16'd40, saved ^ 32'h0105, 1);
  reg_write(REG_SLOT_CFG0 + 16'hC, 32'(12 | 5 << 8 | 3 << 16), 1);
  reg_read(REG_SLOT_STATUS0 + 16'hC, data);
  if (!data[SLOT_CHECKING_BIT])
    fail($sformatf("slot 3 check ended before the protection writes were done: status %h", data));
  reg_poll(REG_SLOT_STATUS0 + 16'hC, 32'h2, 32'h0, 200, "slot 3 check ends");
  reg_expect(REG_SLOT_STATUS0 + 16'hC, 32'h7F77, 32'h0014, "slot 3 of zeros rejected with ERR 1");
  reg_expect(REG_SLOT_CTRL0 + 16'hC, '1, 32'h0, "SLOT_CTRL3 after the rejection");
  reg_expect(REG_IRQ_STATUS, 32'h10, 32'h10, "IRQ SLOT after a failed check");
  reg_expect(REG_CT_WINDOW + 16'h3000 + 16'd40, '1, 32'h0, "slot 3 window written while checking");
  reg_expect(REG_SLOT_CFG0 + 16'hC, '1, 32'h0, "SLOT_CFG3 written while checking");

  // a disabled slot's MB still sets the overlap range
  slot_disable(2);
  e = make_decode(2, 0, 0, 0, 0, IMG_CLEAN);
  e.dst = e.img0 + 64'(512 + 32 * 17);  // inside the image of MB 20, past one of MB 12 or 16
  if (dgn_dpi_tlm_expected_status(queue_entry(e)) != int'(ST_BAD_DESC))
    fail("model: the overlap with slot 2 disabled is not a bad descriptor");
  e = make_decode(2, 0, 0, 0, 0, IMG_CLEAN);
  e.dst = e.img0 + 64'(512 + 32 * 20);
  if (dgn_dpi_tlm_expected_status(queue_entry(e)) != int'(ST_BAD_SLOT))
    fail("model: the entry past the image of slot 2 is not a bad slot");
  ring_doorbell();
  wait_all();
  slot_enable(2);

  // CTRL.EN SET WHILE NOT IDLE
  memory_profile(400, 100, 100);
  for (int n = 0; n < 4; n++) submit(make_decode(n % 3, 7, 8, 0, BER_1E3));
  reg_poll(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), 2000, "entries fetched");
  reg_write(REG_CTRL, 32'h0);
  reg_expect(REG_STATUS, 32'h5, 32'h0, "jobs in flight with EN cleared");
  reg_write(REG_CTRL, 32'h1, 1);
  reg_expect(REG_CTRL, '1, 32'h0, "CTRL after a refused enable");
  reg_expect(REG_STATUS, 32'h4, 32'h0, "STATUS.ENABLED after a refused enable");
  reg_expect(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), "SQ_HEAD after a refused enable");
  reg_expect(REG_SQ_TAIL, 32'hFFF, 32'(sq_tail), "SQ_TAIL after a refused enable");
  wait_all();
  reg_poll(REG_STATUS, 32'h1, 32'h1, 20000, "drain after the refused enable");
  memory_profile(40, 80, 80);

  // UNLISTED BITS WITH THE ENGINE STOPPED
  spec_write_mask(REG_SQ_BASE_LO, 32'hFFFF_FFFF, 32'hFFFF_FFC0, "SQ_BASE_LO bits 5:0");
  spec_write_mask(REG_SQ_BASE_HI, 32'hFFFF_FFFF, 32'h0000_00FF, "SQ_BASE_HI");
  spec_write_mask(REG_SQ_SIZE, 32'hFFFF_FFFF, 32'h0000_0FFF, "SQ_SIZE");
  spec_write_mask(REG_CQ_BASE_LO, 32'hFFFF_FFFF, 32'hFFFF_FFF0, "CQ_BASE_LO bits 3:0");
  spec_write_mask(REG_CQ_BASE_HI, 32'hFFFF_FFFF, 32'h0000_00FF, "CQ_BASE_HI");
  spec_write_mask(REG_CQ_SIZE, 32'hFFFF_FFFF, 32'h0000_0FFF, "CQ_SIZE");
  spec_write_mask(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 32'h0000_001F, "IRQ_ENABLE");
  spec_write_mask(REG_MS_OFFSET, 32'hFFFF_FFFF, 32'h0000_000F, "MS_OFFSET");
  spec_write_mask(REG_BF_SCHED0 + 16'hC, 32'hFFFF_FFFF, 32'h00FF_FFFF, "BF_SCHED3");
  spec_write_mask(REG_BF_ITER_CAP, 32'hFFFF_FFC7, 32'h0000_003F, "BF_ITER_CAP");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  reg_write(REG_MS_OFFSET, 32'(MS_OFFSET_RESET));
  reg_write(REG_BF_SCHED0 + 16'hC, 32'h006D_B924);
  reg_write(REG_BF_ITER_CAP, 32'(BF_ITER_CAP_RESET));

  // SMALL RINGS: WRAP WITH THE SUBMISSION RING FULL
  rings_setup(4, 4);
  engine_enable();
  for (int round = 0; round < 5; round++) begin
    for (int n = 0; n < 3; n++) begin
      if ((round + n) % 2 == 0) void'(queue_entry(make_encode(n, 0, 1, 2)));
      else void'(queue_entry(make_decode(n, 1, 0, 8, BER_1E3)));
    end
    ring_doorbell();
    wait_all();
    reg_expect(REG_SQ_HEAD, 32'hFFF, 32'(sq_tail), $sformatf("SQ_HEAD after round %0d", round));
  end
  if (cq_phase != 1'b0 || cq_head != 3)
    fail($sformatf("ring rounds end at CQ index %0d phase %0d, expected 3 and 0", cq_head, cq_phase
         ));
  // CQ_TAIL moves on the write response, which can come after the entry is seen in memory
  reg_poll(REG_STATUS, 32'h1, 32'h1, 20000, "idle after the wraps");
  reg_expect(REG_CQ_TAIL, 32'h1_0FFF, {15'd0, cq_phase, 4'd0, 12'(cq_head)},
             "CQ_TAIL after the wraps");

  // doorbells equal to the tail or past the ring size
  reg_write(REG_SQ_TAIL, 32'(sq_tail));
  spec_no_progress(32'(sq_tail), "doorbell equal to the tail");
  reg_write(REG_SQ_TAIL, 32'd4, 1);
  reg_write(REG_SQ_TAIL, 32'hFFF, 1);
  reg_expect(REG_SQ_TAIL, '1, 32'(sq_tail), "SQ_TAIL after refused doorbells");
  spec_no_progress(32'(sq_tail), "refused doorbells");
  reg_write(REG_CQ_HEAD, 32'd4, 1);
  reg_expect(REG_CQ_HEAD, '1, 32'(cq_head), "CQ_HEAD after a refused doorbell");

  // a doorbell while stopped is not fetched and is lost when EN is set
  engine_drain();
  spec_stray_entry(sq_tail);
  spec_stray_entry((sq_tail + 1) % sq_entries);
  reg_write(REG_SQ_TAIL, 32'((sq_tail + 2) % sq_entries));
  reg_expect(REG_SQ_TAIL, '1, 32'((sq_tail + 2) % sq_entries), "doorbell read back while stopped");
  spec_no_progress(32'(sq_tail), "doorbell while stopped");
  reg_expect(REG_CQ_TAIL, '1, 32'(cq_head), "CQ_TAIL with phase 0 before EN is set");
  engine_enable();
  reg_expect(REG_STATUS, 32'h7, 32'h5, "STATUS after EN is set");
  reg_expect(REG_SQ_HEAD, '1, 32'h0, "SQ_HEAD after EN is set");
  reg_expect(REG_SQ_TAIL, '1, 32'h0, "SQ_TAIL after EN is set");
  reg_expect(REG_CQ_HEAD, '1, 32'h0, "CQ_HEAD after EN is set");
  reg_expect(REG_CQ_TAIL, '1, 32'h1 << CQ_TAIL_PHASE_BIT, "CQ_TAIL after EN is set");
  spec_no_progress(32'h0, "lost doorbell after EN is set");
  submit(make_decode(1, 0, 0, 0, BER_1E3));
  submit(make_encode(2, 0, 0, 0));
  finish_checks();
endtask
