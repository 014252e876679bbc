module wk_scrub_tb_ram #(
    parameter int WORDS = 512
) (
    input logic clk,
    input logic rst_n,

    wk_scrub_if.ram port,

    // functional traffic and its error reports, driven by the testbench
    input logic       busy,
    input logic       read_sbe,
    input logic       read_dbe,
    input logic [8:0] read_addr
);

  typedef enum {
    SCRUB_IDLE,
    SCRUB_READ,
    SCRUB_CHECK
  } state_e;

  state_e state;
  int     pointer;
  bit     found_sbe;
  bit     found_dbe;
  bit     word_sbe  [WORDS];
  bit     word_dbe  [WORDS];

  function automatic void set_error(int address, bit double);
    if (double) word_dbe[address] = 1;
    else word_sbe[address] = 1;
  endfunction

  function automatic void clear_errors();
    foreach (word_sbe[i]) word_sbe[i] = 0;
    foreach (word_dbe[i]) word_dbe[i] = 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      state   = SCRUB_IDLE;
      pointer = 0;
      port.ack  <= 1'b0;
      port.sbe  <= 1'b0;
      port.dbe  <= 1'b0;
      port.addr <= '0;
    end else begin
      automatic bit done = 0;
      automatic bit write_back = 0;
      case (state)
        SCRUB_IDLE: if (port.req && !busy) state = SCRUB_READ;
        SCRUB_READ: begin
          found_sbe = word_sbe[pointer];
          found_dbe = word_dbe[pointer];
          state = SCRUB_CHECK;
        end
        default: begin
          write_back = found_sbe && !found_dbe;
          if (!write_back || !busy) begin
            done = 1;
            if (write_back) word_sbe[pointer] = 0;
          end
        end
      endcase
      port.ack <= done;
      port.sbe <= done && write_back;
      port.dbe <= done && found_dbe;
      if (done) begin
        port.addr <= 9'(pointer);
        pointer = (pointer + 1) % WORDS;
        state   = SCRUB_IDLE;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      port.rd_sbe  <= 1'b0;
      port.rd_dbe  <= 1'b0;
      port.rd_addr <= '0;
    end else begin
      port.rd_sbe  <= read_sbe;
      port.rd_dbe  <= read_dbe;
      port.rd_addr <= read_addr;
    end
  end

endmodule
