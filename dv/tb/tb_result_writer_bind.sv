// Response checker bound into every fast-path result writer of a testbench.
bind dgn_result_writer dgn_result_writer_check u_ok_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .follow_i      (1'b1),
    .accept_i      (accept),
    .job_i         (job_i),
    .col_rd_valid_i(col_rd_valid_o),
    .col_rd_col_i  (col_rd_col_o),
    .crc_i         (crc),
    .rsp_valid_i   (rsp_valid_o),
    .rsp_i         (rsp_o),
    .rsp_ready_i   (rsp_ready_i),
    .following_o   (),
    .tag_o         ()
);
