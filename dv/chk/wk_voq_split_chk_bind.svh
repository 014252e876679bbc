bind wk_voq_write wk_voq_split_chk u_split_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .reinit     (reinit),
    .capture    (u_split.capture),
    .capture_hdr(split_beat.data),
    .piece_end  (accept && in_piece && in_eop),
    .more       (in_more),
    .ret_hdr    (in_ret_hdr),
    .ret_data   (in_ret_data),
    .piece_count(piece_count_q)
);
