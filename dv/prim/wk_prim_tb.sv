module wk_prim_tb;

  localparam longint WATCHDOG_CYCLES = 4_000_000;

  localparam int NUM_TESTS = 7;
  localparam int RAM_1RW = 0;
  localparam int SECDED = 1;
  localparam int ECC_RAM = 2;
  localparam int TMR_REG = 3;
  localparam int LFSR = 4;
  localparam int CRC = 5;
  localparam int FIFO = 6;

  logic                   clk;
  logic   [NUM_TESTS-1:0] run;
  logic   [NUM_TESTS-1:0] done;
  int                     errors   [NUM_TESTS];
  string                  test;
  int                     selected;
  longint                 cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // watchdog
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0s ran past %0d cycles", test, cycles);
    end
  end

  initial begin
    run = '0;
    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test=NAME given");
    case (test)
      "ram_1rw": selected = RAM_1RW;
      "secded": selected = SECDED;
      "ecc_ram_traffic", "ecc_ram_errors", "ecc_ram_scrub", "ecc_ram_race", "ecc_ram_wrap",
          "ecc_ram_reset", "ecc_ram_init", "ecc_ram_dbe_once", "ecc_ram_dbe_words":
      selected = ECC_RAM;
      "tmr_reg": selected = TMR_REG;
      "lfsr": selected = LFSR;
      "lcrc", "crc16_dllp": selected = CRC;
      "fifo": selected = FIFO;
      default: $fatal(1, "unknown test %0s", test);
    endcase
    run[selected] = 1'b1;

    // Each sub-test clears its done at time 0, which can come after this
    // point, so the random initial value of done must not end the wait.
    wait (!done[selected]);
    wait (done[selected]);
    if (errors[selected] == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0s, %0d errors", test, errors[selected]);
    end
  end

  // every ram gets an upset hook and a checker
  bind wk_ram_1rw wk_ram_1rw_upset #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_upset ();

  `include "wk_ram_1rw_chk_bind.svh"
  `include "wk_ecc_ram_chk_bind.svh"
  `include "wk_tmr_reg_chk_bind.svh"
  `include "wk_lfsr_chk_bind.svh"
  `include "wk_lcrc_beat_chk_bind.svh"
  `include "wk_fifo_chk_bind.svh"

  // tests
  wk_ram_1rw_test u_ram_1rw_test (
      .clk   (clk),
      .run   (run[RAM_1RW]),
      .done  (done[RAM_1RW]),
      .errors(errors[RAM_1RW])
  );

  wk_secded_test u_secded_test (
      .run   (run[SECDED]),
      .done  (done[SECDED]),
      .errors(errors[SECDED])
  );

  wk_ecc_ram_test u_ecc_ram_test (
      .clk   (clk),
      .run   (run[ECC_RAM]),
      .done  (done[ECC_RAM]),
      .errors(errors[ECC_RAM])
  );

  wk_tmr_reg_test u_tmr_reg_test (
      .clk   (clk),
      .run   (run[TMR_REG]),
      .done  (done[TMR_REG]),
      .errors(errors[TMR_REG])
  );

  wk_lfsr_test u_lfsr_test (
      .clk   (clk),
      .run   (run[LFSR]),
      .done  (done[LFSR]),
      .errors(errors[LFSR])
  );

  wk_crc_test u_crc_test (
      .clk   (clk),
      .run   (run[CRC]),
      .done  (done[CRC]),
      .errors(errors[CRC])
  );

  wk_fifo_test u_fifo_test (
      .clk   (clk),
      .run   (run[FIFO]),
      .done  (done[FIFO]),
      .errors(errors[FIFO])
  );

endmodule
