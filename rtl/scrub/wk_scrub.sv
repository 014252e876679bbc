module wk_scrub
  import wk_pkg::*;
#(
    parameter int                            NUM_RAMS      = 2,
    parameter int                            NUM_UPSET_SRC = 1,
    parameter logic [     NUM_RAMS-1:0][8:0] RAM_LAST      = '1,
    parameter logic [     NUM_RAMS-1:0][3:0] RAM_MEM       = '0,
    parameter logic [     NUM_RAMS-1:0][3:0] RAM_PORT      = '0,
    parameter logic [NUM_UPSET_SRC-1:0][3:0] UPSET_PORT    = '0,
    parameter int                            INTERVAL      = 1024
) (
    input logic clk,
    input logic rst_n,

    wk_blk_cfg_if.unit     blk,
    wk_scrub_if.scrubber   ram  [     NUM_RAMS],
    wk_upset_if.dst        upset[NUM_UPSET_SRC],
    wk_scrub_stat_if.scrub stat,
    wk_err_if.src          err  [    NUM_PORTS]
);

  localparam int ADDR_W = 9;
  localparam int INTERVAL_W = $clog2(INTERVAL);
  localparam int GROUP = 9;
  localparam int NUM_GROUPS = (NUM_RAMS + GROUP - 1) / GROUP;
  localparam int GROUP_COUNT_W = $clog2(2 * GROUP + 1);
  localparam int RAM_COUNT_W = $clog2(2 * NUM_RAMS + 1);
  localparam int RAM_INDEX_W = $clog2(NUM_RAMS);
  localparam int UPSET_BITS = NUM_UPSET_SRC * NUM_UPSET_GROUPS;
  localparam int UPSET_COUNT_W = $clog2(UPSET_BITS + 1);
  localparam int UPSET_INDEX_W = $clog2(UPSET_BITS);
  localparam int WORD_COUNT_W = ADDR_W + 1;

  // ecc_last and upset_last fields
  localparam int LAST_VALID = 31;
  localparam int LAST_SCRUB = 21;
  localparam int LAST_UNCORRECTABLE = 20;

  logic [      INTERVAL_W-1:0]                    pace_q;
  logic                                           tick;
  logic [        NUM_RAMS-1:0]                    req_q;
  logic [        NUM_RAMS-1:0]                    ack;
  logic [        NUM_RAMS-1:0][       ADDR_W-1:0] ack_addr;
  logic [        NUM_RAMS-1:0][ WORD_COUNT_W-1:0] words_q;
  logic [        NUM_RAMS-1:0]                    covered;
  logic [        NUM_RAMS-1:0]                    sbe_q;
  logic [        NUM_RAMS-1:0]                    dbe_q;
  logic [        NUM_RAMS-1:0]                    scrub_sbe_q;
  logic [        NUM_RAMS-1:0]                    scrub_dbe_q;
  logic [        NUM_RAMS-1:0]                    read_sbe_q;
  logic [        NUM_RAMS-1:0]                    read_dbe_q;
  logic [        NUM_RAMS-1:0]                    scrub_found_q;
  logic [        NUM_RAMS-1:0][       ADDR_W-1:0] addr_q;
  logic [        NUM_RAMS-1:0][       ADDR_W-1:0] read_addr_q;
  logic [      NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] sbe_group_q;
  logic [      NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] dbe_group_q;
  logic [      NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] sbe_group;
  logic [      NUM_GROUPS-1:0][GROUP_COUNT_W-1:0] dbe_group;
  logic [     RAM_COUNT_W-1:0]                    sbe_total;
  logic [     RAM_COUNT_W-1:0]                    dbe_total;
  logic                                           ecc_hit;
  logic [     RAM_INDEX_W-1:0]                    ecc_index;
  logic [                31:0]                    ecc_record_q;
  logic                                           ecc_record_valid_q;
  logic [      UPSET_BITS-1:0]                    upset_q;
  logic [   UPSET_COUNT_W-1:0]                    upset_total;
  logic [   UPSET_COUNT_W-1:0]                    upset_total_q;
  logic                                           upset_hit;
  logic [   UPSET_INDEX_W-1:0]                    upset_index;
  logic [   UPSET_INDEX_W-1:0]                    upset_source;
  logic [                31:0]                    upset_record_q;
  logic                                           upset_record_valid_q;
  logic [NUM_UPSET_GROUPS-1:0]                    upset_groups;

  // pace
  always_ff @(posedge clk) begin
    if (!rst_n) pace_q <= '0;
    else pace_q <= pace_q + 1'b1;
  end

  assign tick = blk.scrub_enable && (pace_q == '1);

  // one word per memory and interval, held until done
  for (genvar r = 0; r < NUM_RAMS; r++) begin : g_ram
    // the request drops in the answer cycle, so the memory starts no second word
    assign ram[r].req = req_q[r] && !ram[r].ack;
    assign ack[r] = ram[r].ack;
    assign ack_addr[r] = ram[r].addr;
    assign covered[r] = (words_q[r] > WORD_COUNT_W'(RAM_LAST[r]));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        scrub_sbe_q[r] <= 1'b0;
        scrub_dbe_q[r] <= 1'b0;
        read_sbe_q[r] <= 1'b0;
        read_dbe_q[r] <= 1'b0;
        addr_q[r] <= '0;
        read_addr_q[r] <= '0;
      end else begin
        scrub_sbe_q[r] <= ram[r].ack && ram[r].sbe;
        scrub_dbe_q[r] <= ram[r].ack && ram[r].dbe;
        read_sbe_q[r] <= ram[r].rd_sbe;
        read_dbe_q[r] <= ram[r].rd_dbe;
        addr_q[r] <= ack_addr[r];
        read_addr_q[r] <= ram[r].rd_addr;
      end
    end
  end

  assign sbe_q = scrub_sbe_q | read_sbe_q;
  assign dbe_q = scrub_dbe_q | read_dbe_q;
  assign scrub_found_q = scrub_sbe_q | scrub_dbe_q;

  // Every corrected error counts against the port that owns the memory. A
  // double-bit error that a functional read finds is raised by the unit that
  // read it, so only the scrubber's own finds are raised here.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic [NUM_RAMS-1:0] owned;
    logic                corrected_q;
    logic                uncorrectable_q;

    for (genvar r = 0; r < NUM_RAMS; r++) begin : g_owned
      assign owned[r] = RAM_PORT[r] == 4'(p);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        corrected_q     <= 1'b0;
        uncorrectable_q <= 1'b0;
      end else begin
        corrected_q     <= |(sbe_q & owned);
        uncorrectable_q <= |(scrub_dbe_q & owned);
      end
    end

    always_comb begin
      err[p].event_pulse                      = '0;
      err[p].event_pulse[ERR_CORR_INTERNAL]   = corrected_q;
      err[p].event_pulse[ERR_UNCORR_INTERNAL] = uncorrectable_q;
    end

    assign err[p].hdr_valid = 1'b0;
    assign err[p].hdr       = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) req_q <= '0;
    else req_q <= (req_q & ~ack) | {NUM_RAMS{tick}};
  end

  // pass accounting, words scrubbed per memory since the last pass ended
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_q <= '0;
      stat.passes <= '0;
    end else if (&covered) begin
      words_q <= '0;
      stat.passes <= stat.passes + 1'b1;
    end else begin
      for (int r = 0; r < NUM_RAMS; r++) begin
        if (ack[r] && !covered[r]) words_q[r] <= words_q[r] + 1'b1;
      end
    end
  end

  // ecc event counts, partial sums first
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sbe_group_q <= '0;
      dbe_group_q <= '0;
    end else begin
      sbe_group_q <= sbe_group;
      dbe_group_q <= dbe_group;
    end
  end

  always_comb begin
    sbe_group = '0;
    dbe_group = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int k = 0; k < GROUP; k++) begin
        if (g * GROUP + k < NUM_RAMS) begin
          sbe_group[g] = sbe_group[g] + GROUP_COUNT_W'(scrub_sbe_q[g*GROUP+k]) +
              GROUP_COUNT_W'(read_sbe_q[g*GROUP+k]);
          dbe_group[g] = dbe_group[g] + GROUP_COUNT_W'(scrub_dbe_q[g*GROUP+k]) +
              GROUP_COUNT_W'(read_dbe_q[g*GROUP+k]);
        end
      end
    end
  end

  always_comb begin
    sbe_total = '0;
    dbe_total = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      sbe_total = sbe_total + RAM_COUNT_W'(sbe_group_q[g]);
      dbe_total = dbe_total + RAM_COUNT_W'(dbe_group_q[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.ecc_corrected <= '0;
      stat.ecc_uncorrectable <= '0;
    end else begin
      stat.ecc_corrected <= stat.ecc_corrected + 32'(sbe_total);
      stat.ecc_uncorrectable <= stat.ecc_uncorrectable + 32'(dbe_total);
    end
  end

  // last ecc event, lowest memory index wins a tie
  always_comb begin
    ecc_hit   = 1'b0;
    ecc_index = '0;
    for (int r = NUM_RAMS - 1; r >= 0; r--) begin
      if (sbe_q[r] || dbe_q[r]) begin
        ecc_hit   = 1'b1;
        ecc_index = RAM_INDEX_W'(r);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ecc_record_valid_q <= 1'b0;
      ecc_record_q <= '0;
    end else begin
      ecc_record_valid_q <= ecc_hit;
      ecc_record_q <= '0;
      ecc_record_q[ADDR_W-1:0] <= scrub_found_q[ecc_index] ? addr_q[ecc_index] :
          read_addr_q[ecc_index];
      ecc_record_q[15:12] <= RAM_MEM[ecc_index];
      ecc_record_q[19:16] <= RAM_PORT[ecc_index];
      ecc_record_q[LAST_UNCORRECTABLE] <= scrub_found_q[ecc_index] ? scrub_dbe_q[ecc_index] :
          read_dbe_q[ecc_index];
      ecc_record_q[LAST_SCRUB] <= scrub_found_q[ecc_index];
      ecc_record_q[LAST_VALID] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) stat.ecc_last <= '0;
    else if (ecc_record_valid_q) stat.ecc_last <= ecc_record_q;
    else if (stat.ecc_last_clear) stat.ecc_last[LAST_VALID] <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) stat.dbe_event <= 1'b0;
    else stat.dbe_event <= |scrub_dbe_q;
  end

  // tmr disagreements
  for (genvar s = 0; s < NUM_UPSET_SRC; s++) begin : g_upset
    always_ff @(posedge clk) begin
      if (!rst_n) upset_q[s*NUM_UPSET_GROUPS+:NUM_UPSET_GROUPS] <= '0;
      else upset_q[s*NUM_UPSET_GROUPS+:NUM_UPSET_GROUPS] <= upset[s].disagree;
    end
  end

  always_comb begin
    upset_hit = 1'b0;
    upset_index = '0;
    upset_groups = '0;
    for (int b = UPSET_BITS - 1; b >= 0; b--) begin
      if (upset_q[b]) begin
        upset_hit   = 1'b1;
        upset_index = UPSET_INDEX_W'(b);
      end
    end
    upset_total = '0;
    for (int b = 0; b < UPSET_BITS; b++) begin
      if (upset_q[b]) upset_groups[b%NUM_UPSET_GROUPS] = 1'b1;
      upset_total = upset_total + UPSET_COUNT_W'(upset_q[b]);
    end
  end

  // eight groups per source, so the source is the index without its low bits
  assign upset_source = upset_index >> $clog2(NUM_UPSET_GROUPS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upset_total_q <= '0;
      upset_record_valid_q <= 1'b0;
      upset_record_q <= '0;
      stat.upset_event <= 1'b0;
    end else begin
      upset_total_q <= upset_total;
      upset_record_valid_q <= upset_hit;
      upset_record_q <= '0;
      upset_record_q[2:0] <= upset_index[2:0];
      upset_record_q[11:8] <= UPSET_PORT[upset_source];
      upset_record_q[LAST_VALID] <= 1'b1;
      stat.upset_event <= upset_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.upset_count  <= '0;
      stat.upset_status <= '0;
      stat.upset_last   <= '0;
    end else begin
      stat.upset_count  <= stat.upset_count + 32'(upset_total_q);
      stat.upset_status <= (stat.upset_status & ~stat.upset_status_clear) | upset_groups;
      if (upset_record_valid_q) stat.upset_last <= upset_record_q;
      else if (stat.upset_last_clear) stat.upset_last[LAST_VALID] <= 1'b0;
    end
  end

endmodule
