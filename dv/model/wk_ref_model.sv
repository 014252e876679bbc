module wk_ref_model
  import wk_pkg::*;
  import wk_tb_pkg::*;
  import wk_ref_model_pkg::*;
(
    input logic                                       clk,
    input logic                                       rst_n,
    input logic    [NUM_ROOT_PORTS-1:0]               link_up,
    input logic    [NUM_ROOT_PORTS-1:0]               link_disable,
    input logic    [NUM_ROOT_PORTS-1:0]               rx_valid,
    input logic    [NUM_ROOT_PORTS-1:0][  BEAT_W-1:0] rx_data,
    input logic    [NUM_ROOT_PORTS-1:0]               rx_sop,
    input logic    [NUM_ROOT_PORTS-1:0]               rx_eop,
    input wk_pkt_e [NUM_ROOT_PORTS-1:0]               rx_type,
    input logic    [NUM_ROOT_PORTS-1:0][NBYTES_W-1:0] rx_nbytes,
    input logic    [NUM_ROOT_PORTS-1:0]               tx_valid,
    input logic    [NUM_ROOT_PORTS-1:0]               tx_ready,
    input logic    [NUM_ROOT_PORTS-1:0][  BEAT_W-1:0] tx_data,
    input logic    [NUM_ROOT_PORTS-1:0]               tx_sop,
    input logic    [NUM_ROOT_PORTS-1:0]               tx_eop,
    input wk_pkt_e [NUM_ROOT_PORTS-1:0]               tx_type,
    input logic    [NUM_ROOT_PORTS-1:0]               tx_nullify,
    input logic    [               3:0]               intx
);

  /* verilator no_inline_module */

  initial ref_model = new();

  // the models log at the rising edge, the reference model takes the logs at the falling one
  always @(negedge clk) begin
    ref_model.link_disable = link_disable;
    ref_model.intx = intx;
    if (!rst_n) ref_model.reset_model();
    else begin
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
      ref_model.watch_link(p, link_up[p], link_disable[p], tx_valid[p] && tx_ready[p], tx_sop[p],
                           tx_eop[p], tx_type[p] == PKT_TLP, tx_data[p][15:0], tx_nullify[p],
                           rx_valid[p] && rx_sop[p] && rx_eop[p] && rx_type[p] == PKT_DLLP,
                           int'(rx_nbytes[p]), rx_data[p][47:0]);
      for (int p = 0; p < NUM_ROOT_PORTS; p++)
      ref_model.watch_return(p, link_up[p], rx_valid[p], rx_sop[p], rx_eop[p],
                             rx_type[p] == PKT_TLP, int'(rx_nbytes[p]), rx_data[p],
                             tx_valid[p] && tx_ready[p], tx_sop[p], tx_type[p] == PKT_TLP,
                             tx_data[p][7:0]);
      ref_model.step();
    end
  end

endmodule
