module wk_sched_cover
  import wk_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic [NUM_PORTS-1:0]             grant_valid,
    input logic [NUM_PORTS-1:0][PORT_W-1:0] grant_out
);

  // each of the 56 peer pairs carrying traffic
  for (genvar source = 0; source < NUM_ROOT_PORTS; source++) begin : g_source
    for (genvar target = 0; target < NUM_ROOT_PORTS; target++) begin : g_target
      if (source != target) begin : g_pair
        c_peer_pair :
        cover property (@(posedge clk) disable iff (!rst_n)
            grant_valid[source] && grant_out[source] == PORT_W'(target));
      end
    end
  end

endmodule
