bind wk_lcrc_beat wk_lcrc_beat_chk u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (valid),
    .nbytes   (nbytes),
    .crc      (crc),
    .crc_valid(crc_valid)
);
