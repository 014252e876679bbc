module wk_ram_upset_site
  import wk_tb_pkg::*;
  import wk_scrub_mon_pkg::*;
#(
    parameter int WORDS = 512,
    parameter int WIDTH = 72
) (
    input logic clk
);

  int site;

  initial site = add_upset_site($sformatf("%m"), SITE_RAM, WORDS, WIDTH);

  // the flip itself goes through the ram's own upset hook, bound beside this one
  always @(upset_kick) begin
    if (upset_target == site) begin
      @(negedge clk);
      u_upset.flip(upset_word, upset_bit);
      upset_hits++;
    end
  end

  always @(peek_kick) begin
    if (peek_target == site) begin
      @(negedge clk);
      u_upset.peek(peek_word, peek_bit, peek_value);
      peek_hits++;
    end
  end

endmodule
