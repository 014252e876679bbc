bind wk_voq_write wk_voq_split_chk #(
    .ROOT_PORT(INPUT != HOST_PORT)
) u_split_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .reinit      (reinit),
    .offered     (tlp_in.valid && init_done),
    .port_blocked(blocked[INPUT]),
    .taken       (tlp_in.ready),
    .capture     (u_split.capture),
    .capture_hdr (split_beat.data),
    .piece_end   (accept && in_piece && in_eop),
    .more        (in_more),
    .good        (in_good),
    .ret_hdr     (in_ret_hdr),
    .ret_data    (in_ret_data),
    .piece_count (piece_count_q)
);
