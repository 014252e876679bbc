module wk_cpl_tracker_fv
  import wk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [TAG_INDEX_W-1:0] track_index,
    input logic                   alloc_valid,
    input logic                   depart_check,
    input logic [      TAG_W-1:0] depart_tag
);

  // inputs of the tracker left undriven here are free in every cycle
  wk_tag_if tag ();
  wk_depart_if depart ();
  wk_blk_cfg_if blk ();
  wk_contain_if contain ();
  wk_err_if err[NUM_ROOT_PORTS] ();
  wk_upset_if upset ();

  logic time_tick;

  assign tag.alloc_valid = alloc_valid;
  assign depart.check    = depart_check;
  assign depart.tag      = depart_tag;

  wk_cpl_tracker u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .tag      (tag),
      .depart   (depart),
      .blk      (blk),
      .contain  (contain),
      .err      (err),
      .upset    (upset),
      .time_tick(time_tick)
  );

  // reset in the first cycle, one tag followed throughout
  logic first = 1'b1;

  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) assume (!rst_n);
  end

  always_ff @(posedge clk) begin
    if (!first) assume (track_index == $past(track_index));
  end

  logic                 alloc_hit;
  logic                 final_hit;
  logic                 end_hit;
  logic                 open_q;
  logic [TAG_GEN_W-1:0] gen_q;

  assign alloc_hit = tag.alloc_valid && tag.alloc_ready &&
      tag.alloc_tag[TAG_INDEX_W-1:0] == track_index;
  assign final_hit = tag.result_final && u_dut.commit_index == track_index;
  assign end_hit = tag.end_valid && tag.end_tag[TAG_INDEX_W-1:0] == track_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      gen_q  <= '0;
    end else if (alloc_hit) begin
      open_q <= 1'b1;
      gen_q  <= tag.alloc_tag[TAG_W-1:TAG_INDEX_W];
    end else if (final_hit || end_hit) begin
      open_q <= 1'b0;
    end
  end

  // properties
  always_ff @(posedge clk) begin
    if (rst_n && !first) begin
      a_grant_free : assert (!alloc_hit || !open_q);
      a_final_once : assert (!final_hit || (open_q && u_dut.commit_gen == gen_q));
      a_end_once : assert (!end_hit || (open_q && tag.end_tag[TAG_W-1:TAG_INDEX_W] == gen_q));
      a_one_commit : assert (!(tag.result_valid && tag.end_valid));
      a_depart_in_use : assert (!(depart.live && depart.tag == {gen_q, track_index}) || open_q);
    end
  end

endmodule
