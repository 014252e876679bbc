module wk_ecc_ram_chk #(
    parameter  int WORDS  = 512,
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
    input logic [ADDR_W-1:0] ram_addr
);

  logic              pending_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic              raced_q;
  logic [ADDR_W-1:0] expect_addr_q;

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

  c_write_back :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_write);

  c_write_back_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_ack && scrub_sbe && raced_q);

endmodule
