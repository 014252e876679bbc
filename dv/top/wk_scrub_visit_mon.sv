module wk_scrub_visit_mon
  import wk_scrub_mon_pkg::*;
#(
    parameter int WORDS = 512,
    parameter int ADDR_W = 9
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req,
    input logic              we,
    input logic [ADDR_W-1:0] addr,
    input logic              scrub_ack,
    input logic [ADDR_W-1:0] scrub_addr,
    input logic              scrub_sbe,
    input logic              scrub_dbe
);

  int mem;

  initial mem = add_scrub_mem($sformatf("%m"), WORDS);

  always @(posedge clk) begin
    if (!rst_n) scrub_reset(mem);
    else begin
      if (scrub_ack) scrub_visit(mem, int'(scrub_addr), scrub_sbe, scrub_dbe);
      if (req) functional_access(mem, int'(addr), we);
    end
  end

endmodule
