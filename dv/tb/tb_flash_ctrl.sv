module tb_flash_ctrl;
  import tb_dpi_pkg::*;

  // PAGE AND READS
  byte unsigned page[IMAGE_MAX];
  byte unsigned reads[READS_MAX][IMAGE_MAX];
  byte unsigned scratch[IMAGE_MAX];
  int page_len = 0;
  int read_count = 0;
  int sigma_milli = 400;
  int step_milli = 200;

  // Images go to an area of their own, 32-byte aligned at random offsets in a 512-byte block
  longint unsigned area_next = 64'h00_8000_0000;
  int unsigned pages_read = 0;
  int unsigned images_placed = 0;

  function automatic longint unsigned area_alloc(int len);
    longint unsigned addr = area_next + 32 * $urandom_range(15);
    area_next = (addr + 64'(len) + 63) & ~64'd31;
    return addr;
  endfunction

  function automatic void program_page(input byte unsigned image[IMAGE_MAX], input int len);
    page = image;
    page_len = len;
    read_count = 0;
  endfunction

  // READ MODES
  function automatic void read_clean(int count);
    for (int k = 0; k < count; k++) reads[k] = page;
    read_count = count;
    pages_read++;
  endfunction

  // Erased cells read 1 at every threshold
  function automatic void read_erased(int count);
    for (int k = 0; k < count; k++)
      for (int b = 0; b < page_len; b++) reads[k][b] = 8'hFF;
    read_count = count;
    pages_read++;
  endfunction

  // One read with random bit errors at a raw error rate in errors per 10^9 bits
  function automatic int read_hard(int ber_ppb);
    int flipped;
    scratch = page;
    flipped = dgn_dpi_channel_hard(scratch, page_len, ber_ppb);
    reads[0] = scratch;
    read_count = 1;
    pages_read++;
    return flipped;
  endfunction

  // Threshold-voltage reads at 0, -d, +d, -2d and +2d, in that order
  function automatic void read_vt(int sigma, int step, int count);
    sigma_milli = sigma;
    step_milli = step;
    dgn_dpi_channel_vt(page, page_len, sigma, step, count);
    for (int k = 0; k < count; k++) begin
      dgn_dpi_channel_vt_image(k, scratch, page_len);
      reads[k] = scratch;
    end
    read_count = count;
    pages_read++;
  endfunction

  // Reads at thresholds t0 + k * step of cells whose levels drifted by d0 (storing 0) and d1
  // (storing 1), all in thousandths of the cell distance to threshold 0
  function automatic void read_levels(int sigma, int d0, int d1, int t0, int step, int count);
    dgn_dpi_channel_levels(page, page_len, sigma, d0, d1, t0, step, count);
    for (int k = 0; k < count; k++) begin
      dgn_dpi_channel_vt_image(k, scratch, page_len);
      reads[k] = scratch;
    end
    read_count = count;
    pages_read++;
  endfunction

  // LLR table of the latest noise level in the descriptor layout, scaled so that a single read
  // is worth hard_app APP units
  int hard_app = 8;

  function automatic logic [31:0] llr_table(int count);
    return 32'(dgn_dpi_channel_llr(sigma_milli, step_milli, count, hard_app));
  endfunction

  // PLACEMENT
  // Image 0 and the list of images 1 to 4. List entries past the last read hold addresses
  // that would fail every check, because the block must ignore them.
  function automatic void place(output longint unsigned img0, output longint unsigned imglist);
    longint unsigned addr[READS_MAX];
    logic [255:0] list;
    for (int k = 0; k < read_count; k++) begin
      addr[k] = area_alloc(page_len);
      scratch = reads[k];
      for (int b = 0; b < page_len; b++) tb_top.u_mem.write_byte(addr[k] + 64'(b), scratch[b]);
      dgn_dpi_tlm_mem_write(addr[k], scratch, page_len);
      images_placed++;
    end
    for (int k = 1; k < READS_MAX; k++)
      list[64*(k-1)+:64] = k < read_count ? addr[k] : {$urandom, $urandom} | 64'h1;
    imglist = area_alloc(32);
    for (int b = 0; b < 32; b++) begin
      scratch[b] = list[8*b+:8];
      tb_top.u_mem.write_byte(imglist + 64'(b), scratch[b]);
    end
    dgn_dpi_tlm_mem_write(imglist, scratch, 32);
    img0 = addr[0];
  endfunction

  // A list entry rewritten, for the image-list checks
  function automatic void list_patch(longint unsigned imglist, int entry, longint unsigned value);
    for (int b = 0; b < 8; b++) begin
      scratch[b] = 8'(value >> (8 * b));
      tb_top.u_mem.write_byte(imglist + 64'(8 * (entry - 1) + b), scratch[b]);
    end
    dgn_dpi_tlm_mem_write(imglist + 64'(8 * (entry - 1)), scratch, 8);
  endfunction

endmodule
