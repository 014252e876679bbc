module wk_tl_egress_chk
  import wk_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  in_valid,
    input logic                                  in_ready,
    input logic                                  in_eop,
    input logic                                  out_valid,
    input logic                                  out_ready,
    input logic    [     BEAT_W-1:0]             out_data,
    input logic                                  out_sop,
    input logic                                  out_eop,
    input logic    [   NBYTES_W-1:0]             out_nbytes,
    input logic                                  out_nullify,
    input wk_mps_e                               mps,
    input logic    [NUM_CLASSES-1:0]             claim_valid,
    input logic    [NUM_CLASSES-1:0][PORT_W-1:0] claim_src,
    input logic                                  overflow,
    input logic                                  underflow,
    input logic                                  blocked
);

  a_in_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("wk_tl_egress: input ready in reset");

  a_out_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !out_valid)
  else $error("wk_tl_egress: output valid in reset");

  // a blocked port withdraws its beat, and the data link layer drops the packet
  a_out_held :
  assert property (@(posedge clk) disable iff (!rst_n || blocked)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ) && $stable(
      out_sop
  ) && $stable(
      out_eop
  ) && $stable(
      out_nbytes
  ) && $stable(
      out_nullify
  ))
  else $error("wk_tl_egress: output beat changed before it was taken");

  logic open_q;

  always_ff @(posedge clk) begin
    if (!rst_n || blocked) open_q <= 1'b0;
    else if (out_valid && out_ready) open_q <= !out_eop;
  end

  // a blocked port sends nothing and takes every beat, one a cycle
  a_blocked_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) blocked && $past(blocked) |-> !out_valid)
  else $error("wk_tl_egress: beat offered to the link of a blocked port");

  a_blocked_takes :
  assert property (@(posedge clk) disable iff (!rst_n) blocked && $past(
      blocked
  ) && $past(
      blocked, 2
  ) |-> in_ready)
  else $error("wk_tl_egress: blocked port held back a beat from the reassembly");

  a_framing :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_sop == !open_q)
  else $error("wk_tl_egress: sop out of place");

  // The link cannot idle inside a packet, so a released tlp must arrive and
  // leave without gaps. A blocked port stops reading its pool and has no link.
  logic in_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) in_open_q <= 1'b0;
    else if (in_valid && in_ready) in_open_q <= !in_eop;
  end

  a_in_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || blocked) in_open_q |-> in_valid)
  else $error("wk_tl_egress: gap inside a tlp from the reassembly");

  a_out_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n || blocked) open_q |-> out_valid)
  else $error("wk_tl_egress: gap inside a tlp toward the data link layer");

  // nothing above the port's mps reaches the link
  logic [ 2:1] fmt;
  logic [10:0] length;

  assign fmt = out_data[7:6];
  assign length = (tlp_length(out_data) == '0) ? 11'd1024 : 11'(tlp_length(out_data));

  a_within_mps :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_sop && !out_nullify && fmt[1] |-> length <= (11'd32 << $past(
      mps
  )))
  else $error("wk_tl_egress: tlp of %0d dwords above the mps", length);

  // claims
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_claim
    a_claim_held :
    assert property (@(posedge clk) disable iff (!rst_n) claim_valid[cls] && $past(
        claim_valid[cls]
    ) |-> $stable(
        claim_src[cls]
    ))
    else $error("wk_tl_egress: claimant changed while the claim stood");

    a_claim_input :
    assert property (@(posedge clk) disable iff (!rst_n)
        claim_valid[cls] |-> claim_src[cls] < PORT_W'(NUM_PORTS))
    else $error("wk_tl_egress: claim by a port that does not exist");
  end

  a_reservations_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow && !underflow)
  else $error("wk_tl_egress: reservation record overflow or underflow");

endmodule
