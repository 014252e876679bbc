module wk_ecc_ram_chk #(
    parameter  int WORDS  = 512,
    parameter  int LANES  = 4,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic              rvalid,
    input logic              rd_sbe,
    input logic              rd_dbe,
    input logic              init_done,
    input logic              scrub_req,
    input logic              scrub_ack,
    input logic [ADDR_W-1:0] scrub_addr,
    input logic              scrub_sbe,
    input logic              scrub_dbe,
    input logic              scrub_read,
    input logic              scrub_write,
    input logic              scrub_done,
    input logic [ LANES-1:0] lane_dbe,
    input logic [ADDR_W-1:0] ram_addr
);

  // words whose uncorrectable lanes have been reported and are kept
  localparam int REPORTED_WORDS = 4;
  localparam int COUNT_W = $clog2(REPORTED_WORDS + 1);

  logic               pending_q;
  logic [ ADDR_W-1:0] read_addr_q;
  logic               raced_q;
  logic [ ADDR_W-1:0] expect_addr_q;

  logic [  LANES-1:0] kept_q        [WORDS];
  logic [COUNT_W-1:0] kept_count_q;
  logic [COUNT_W-1:0] kept_count;
  logic               decode_q;
  logic [  LANES-1:0] found_q;
  logic [  LANES-1:0] known_q;
  logic               expect_dbe_q;
  logic               raced_now;
  logic               keep_word;
  logic               drop_word;
  logic               write_drop;

  // scrub bookkeeping
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q     <= 1'b0;
      read_addr_q   <= '0;
      raced_q       <= 1'b0;
      expect_addr_q <= '0;
    end else begin
      if (scrub_read) pending_q <= 1'b1;
      else if (scrub_ack) pending_q <= 1'b0;
      if (scrub_read) read_addr_q <= ram_addr;
      if (scrub_read) raced_q <= 1'b0;
      else if (req && we && addr == read_addr_q) raced_q <= 1'b1;
      if (scrub_ack) begin
        expect_addr_q <= (scrub_addr == ADDR_W'(WORDS - 1)) ? '0 : scrub_addr + 1'b1;
      end
    end
  end

  // Reference of the reported words. Every outcome is decided in the cycle
  // that the word is done, before any functional write of that cycle.
  assign raced_now = raced_q || (req && we && addr == read_addr_q);
  assign keep_word = scrub_done && !raced_now && found_q != '0 && known_q == '0 &&
      kept_count_q != COUNT_W'(REPORTED_WORDS);
  assign drop_word = scrub_done && !raced_now && found_q == '0 && known_q != '0;
  assign write_drop = req && we && kept_q[addr] != '0;

  always_comb begin
    kept_count = kept_count_q;
    if (keep_word) kept_count = kept_count + 1'b1;
    if (drop_word) kept_count = kept_count - 1'b1;
    if (write_drop) kept_count = kept_count - 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decode_q     <= 1'b0;
      found_q      <= '0;
      known_q      <= '0;
      expect_dbe_q <= 1'b0;
      kept_count_q <= '0;
      for (int word = 0; word < WORDS; word++) kept_q[word] <= '0;
    end else begin
      decode_q <= scrub_read;
      if (scrub_read) known_q <= kept_q[ram_addr];
      if (decode_q) found_q <= lane_dbe;
      if (scrub_done) expect_dbe_q <= (found_q & ~known_q) != '0;
      if (scrub_done && !raced_now && (known_q != '0 || keep_word)) kept_q[read_addr_q] <= found_q;
      if (req && we) kept_q[addr] <= '0;
      kept_count_q <= kept_count;
    end
  end

  // initialization
  a_no_access_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !init_done |-> !req)
  else $error("wk_ecc_ram: functional access before initialization ended");

  a_init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) init_done |=> init_done)
  else $error("wk_ecc_ram: initialization restarted without a reset");

  // functional port
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) req && !we |-> ##2 rvalid)
  else $error("wk_ecc_ram: read data not valid two cycles after the read");

  a_no_stray_rvalid :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> $past(req && !we && rst_n, 2))
  else $error("wk_ecc_ram: rvalid without a read");

  a_error_flags_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_sbe || rd_dbe) |-> rvalid)
  else $error("wk_ecc_ram: read error flag without rvalid");

  // scrub slot
  a_scrub_read_in_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_read |-> !req && scrub_req)
  else $error("wk_ecc_ram: scrub read without request or in a busy slot");

  a_scrub_write_in_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_write |-> !req)
  else $error("wk_ecc_ram: scrub write-back in a busy slot");

  a_one_scrub_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_read |-> !pending_q || scrub_ack)
  else $error("wk_ecc_ram: scrub read while another is in flight");

  a_ack_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_ack |-> pending_q)
  else $error("wk_ecc_ram: scrub ack without a scrub read");

  a_ack_names_read_word :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_ack |-> scrub_addr == read_addr_q)
  else $error("wk_ecc_ram: scrub ack for word %0d, read %0d", scrub_addr, read_addr_q);

  a_flags_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      (scrub_sbe || scrub_dbe) |-> scrub_ack && !(scrub_sbe && scrub_dbe))
  else $error("wk_ecc_ram: scrub flags without ack or both set");

  a_scrub_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_read |-> ram_addr == (scrub_ack ?
          ((scrub_addr == ADDR_W'(WORDS - 1)) ? '0 : scrub_addr + 1'b1) : expect_addr_q))
  else $error("wk_ecc_ram: scrub read of word %0d out of order", ram_addr);

  // A functional write between the scrub read and the write-back already
  // holds good data, so the write-back must not overwrite it.
  a_write_back_not_overtaken :
  assert property (@(posedge clk) disable iff (!rst_n)
      scrub_write |-> pending_q && !raced_q && ram_addr == read_addr_q)
  else $error("wk_ecc_ram: scrub write-back after a functional write to word %0d", ram_addr);

  // A word keeps its lanes until it is written, so an upset left in place is
  // reported once unless every entry was taken when it was found.
  a_dbe_reported_once :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_ack && scrub_dbe |-> expect_dbe_q)
  else $error("wk_ecc_ram: word %0d reported uncorrectable again without a write", scrub_addr);

  a_dbe_new_lane_reported :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_ack && expect_dbe_q |-> scrub_dbe)
  else $error("wk_ecc_ram: new uncorrectable lane of word %0d not reported", scrub_addr);

  c_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_write);

  c_write_back_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_ack && scrub_sbe && raced_q);

  c_dbe_not_reported_again :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_ack && !scrub_dbe && found_q != '0);

  c_dbe_words_full :
  cover property (@(posedge clk) disable iff (!rst_n)
      scrub_ack && scrub_dbe && kept_count_q == COUNT_W'(REPORTED_WORDS));

endmodule
