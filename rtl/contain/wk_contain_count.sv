module wk_contain_count
  import wk_pkg::*;
  import wk_reg_pkg::*;
#(
    parameter int NUM_SRC = 1
) (
    input logic clk,
    input logic rst_n,

    wk_discard_if.dst     discard    [       NUM_SRC],
    wk_replay_drop_if.dst replay_drop[NUM_ROOT_PORTS],

    input  logic [NUM_ROOT_PORTS-1:0][NUM_DISCARD_KINDS-1:0]              clear,
    output logic [NUM_ROOT_PORTS-1:0][NUM_DISCARD_KINDS-1:0][COUNT_W-1:0] count
);

  localparam int INC_W = $clog2(NUM_SRC + 1);
  localparam int REPLAY_INC_W = (INC_W > SEQ_W ? INC_W : SEQ_W) + 1;

  logic        [NUM_SRC-1:0]             valid_q;
  logic        [NUM_SRC-1:0][PORT_W-1:0] port_q;
  wk_discard_e [NUM_SRC-1:0]             kind_q;

  // sources registered, then counted per port and kind, then added
  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src
    always_ff @(posedge clk) begin
      if (!rst_n) valid_q[s] <= 1'b0;
      else valid_q[s] <= discard[s].valid;
    end

    always_ff @(posedge clk) begin
      port_q[s] <= discard[s].port;
      kind_q[s] <= discard[s].kind;
    end
  end

  for (genvar p = 0; p < NUM_ROOT_PORTS; p++) begin : g_port
    logic             drop_valid_q;
    logic [SEQ_W-1:0] drop_count_q;

    always_ff @(posedge clk) begin
      if (!rst_n) drop_valid_q <= 1'b0;
      else drop_valid_q <= replay_drop[p].valid;
    end

    always_ff @(posedge clk) drop_count_q <= replay_drop[p].count;

    for (genvar k = 0; k < NUM_DISCARD_KINDS; k++) begin : g_kind
      // the replay counter also takes the link-down drop of its port as one count
      localparam bit REPLAY = k == int'(DISCARD_REPLAY);
      localparam int KIND_INC_W = REPLAY ? REPLAY_INC_W : INC_W;

      logic [KIND_INC_W-1:0] inc;
      logic [KIND_INC_W-1:0] inc_q;

      always_comb begin
        inc = '0;
        for (int s = 0; s < NUM_SRC; s++) begin
          inc += KIND_INC_W'(valid_q[s] && port_q[s] == PORT_W'(p) && kind_q[s] == wk_discard_e'(k));
        end
        if (REPLAY && drop_valid_q) inc += KIND_INC_W'(drop_count_q);
      end

      always_ff @(posedge clk) begin
        if (!rst_n) inc_q <= '0;
        else inc_q <= inc;
      end

      wk_reg_counter #(
          .INC_W(KIND_INC_W)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(clear[p][k]),
          .inc  (inc_q),
          .value(count[p][k])
      );
    end
  end

endmodule
