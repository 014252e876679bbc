module wk_voq_tb;
  import wk_pkg::*;
  import wk_voq_model_pkg::*;

  localparam int PORT = 3;
  localparam int WATCHDOG = 400000;

  // queue memories of input 8 that the reinitialization tests corrupt
  localparam int HOST_LINK = 0;
  localparam int HOST_DESC = 1;
  localparam int HOST_FREE = 2;

  // first check bit of the first 72-bit lane of a word
  localparam int BANK_CHECK_BIT = 64;

  logic  clk = 0;
  logic  rst_n = 0;
  string test;

  always #1 clk = ~clk;

  wk_voq_harness #(
      .INPUT(PORT)
  ) h (
      .clk  (clk),
      .rst_n(rst_n)
  );

  wk_voq_harness #(
      .INPUT(HOST_PORT)
  ) hh (
      .clk  (clk),
      .rst_n(rst_n)
  );

  `include "wk_voq_chk_bind.svh"

  `include "wk_voq_split_chk_bind.svh"

  // bit flips in any memory, wherever its tiling placed the word
  bind wk_ram_1rw wk_ram_1rw_upset #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_upset ();

  // watchdog, which a long test may extend
  int watchdog_cycles = WATCHDOG;

  initial begin
    while (h.cycle < watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test, watchdog_cycles);
  end

  function automatic longint addr_of(int serial);
    return 64'h0000_0000_4000_0000 + 64'(serial) * 64'h1000;
  endfunction

  // random tlp toward port j
  function automatic voq_tlp random_tlp(int j, int max_dw = 128);
    voq_tlp t;
    int s;
    int pick;
    s = h.next_serial();
    pick = $urandom % 10;
    if (pick < 4) t = make_mwr(s, addr_of(s) + 4 * ($urandom % 64), 1 + $urandom % max_dw);
    else if (pick < 6) t = make_mrd(s, addr_of(s), 1 + $urandom % 64);
    else if (pick < 9)
      t = make_cpl(s, 1 + $urandom % max_dw, 7'($urandom), 4 * (1 + $urandom % 64));
    else t = make_cfg(s, $urandom % 2, 8'(j + 1));
    t.dest = j;
    t.order_id = 16'($urandom % 8);
    return t;
  endfunction

  task automatic reset_all();
    rst_n = 0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    @(posedge clk);
  endtask

  // mixed traffic to several outputs
  task automatic t_basic();
    for (int n = 0; n < 300; n++) begin
      voq_tlp t;
      t = random_tlp($urandom % NUM_PORTS);
      h.send(t, $urandom % 3);
    end
    h.wait_drained();
    h.check_returns();
    h.check_discards();
  endtask

  // small tlps share cells, within the partner's initial header credits
  task automatic t_packing();
    h.grant_enable = 0;
    for (int n = 0; n < 40; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_mwr(s, addr_of(s), 1 + $urandom % 3);
      t.dest = 5;
      h.send(t);
    end
    for (int n = 0; n < 24; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_cpl(s, (n % 3 == 0) ? 0 : 1 + $urandom % 6, 7'(4 * n), 64);
      t.dest = 1;
      h.send(t);
    end
    h.grant_enable = 1;
    h.wait_drained();
    if (h.packed_cells == 0) h.fail("no cell was packed");

    // a partner that advertised two posted headers takes two tlps per cell at most
    h.blocked[6] = 1;
    repeat (4) @(posedge clk);
    h.set_credits(6, CLS_P, 2, 1024);
    h.blocked[6] = 0;
    repeat (4) @(posedge clk);
    h.grant_enable = 0;
    for (int n = 0; n < 16; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_mwr(s, addr_of(s), 1);
      t.dest = 6;
      h.send(t);
    end
    h.grant_enable = 1;
    h.wait_drained();
    $display("packed cells %0d holding %0d tlps", h.packed_cells, h.packed_tlps);
    h.check_returns();
  endtask

  // posted tlp stuck without credits, then tlps that may or may not pass it
  task automatic hold_posted(int j, output voq_tlp p);
    int s;
    h.set_credits(j, CLS_P, 0, 0);
    s = h.next_serial();
    p = make_mwr(s, addr_of(s), 4);
    p.dest = j;
    p.order_id = 16'h0105;
    h.send(p);
  endtask

  task automatic release_posted(int j);
    h.give_credits(j, CLS_P, 64, 1024);
    h.wait_drained();
  endtask

  function automatic bit still_queued(int j, voq_tlp t);
    foreach (h.pending[j][k]) if (h.pending[j][k] == t) return 1;
    return 0;
  endfunction

  // A cell takes a relaxed tlp and a strict one apart, so the relaxed one
  // passes a stuck posted write and the strict one behind it does not.
  task automatic t_pack_relax();
    voq_tlp p;
    voq_tlp relaxed;
    voq_tlp strict;
    voq_tlp ido_read;
    voq_tlp plain_read;
    int s;
    hold_posted(5, p);
    h.grant_enable = 0;
    s = h.next_serial();
    relaxed = make_cpl(s, 1, 7'h08, 4, 1);
    relaxed.ro = 1;
    s = h.next_serial();
    strict = make_cpl(s, 1, 7'h0C, 4);
    s = h.next_serial();
    ido_read = make_mrd(s, addr_of(s), 1, 4'hF, 4'h0, 1);
    ido_read.ido = 1;
    ido_read.order_id = 16'h0333;
    s = h.next_serial();
    plain_read = make_mrd(s, addr_of(s), 1);
    plain_read.order_id = 16'h0333;
    relaxed.dest = 5;
    strict.dest = 5;
    ido_read.dest = 5;
    plain_read.dest = 5;
    h.send(relaxed);
    h.send(strict);
    h.send(ido_read);
    h.send(plain_read);
    h.grant_enable = 1;
    repeat (200) @(posedge clk);
    if (still_queued(5, relaxed)) h.fail("relaxed completion did not pass the posted write");
    if (!still_queued(5, strict)) h.fail("strict completion passed the posted write");
    if (still_queued(5, ido_read)) h.fail("id-based ordering read did not pass the posted write");
    if (!still_queued(5, plain_read)) h.fail("strict read passed the posted write");
    release_posted(5);
    h.check_returns();
  endtask

  // posted writes pass a read that has no credits
  task automatic t_posted_pass();
    voq_tlp r;
    int s;
    h.set_credits(2, CLS_NP, 0, 0);
    s = h.next_serial();
    r = make_mrd(s, addr_of(s), 16);
    r.dest = 2;
    h.send(r);
    for (int n = 0; n < 20; n++) begin
      voq_tlp t;
      s = h.next_serial();
      t = make_mwr(s, addr_of(s), 1 + $urandom % 40);
      t.dest = 2;
      h.send(t, 2);
    end
    repeat (400) @(posedge clk);
    if (h.pending[2].size() != 1 || !still_queued(2, r))
      h.fail("posted writes did not pass the blocked read");
    h.give_credits(2, CLS_NP, 8, 8);
    h.wait_drained();
    h.check_returns();
  endtask

  // relaxed ordering, relaxed completions and id-based ordering pass a stuck posted write
  task automatic t_relax();
    voq_tlp p;
    voq_tlp ro_cpl;
    voq_tlp io_cpl;
    voq_tlp ido_other;
    voq_tlp ido_same;
    voq_tlp plain;
    int s;
    hold_posted(4, p);
    s = h.next_serial();
    ro_cpl = make_cpl(s, 2, 7'h10, 8, 1);
    ro_cpl.ro = 1;
    s = h.next_serial();
    io_cpl = make_cpl(s, 0, 7'h00, 4);
    io_cpl.relaxed = 1;
    s = h.next_serial();
    ido_other = make_mrd(s, addr_of(s), 2, 4'hF, 4'hF, 1);
    ido_other.ido = 1;
    ido_other.order_id = 16'h0207;
    s = h.next_serial();
    ido_same = make_mrd(s, addr_of(s), 2, 4'hF, 4'hF, 1);
    ido_same.ido = 1;
    ido_same.order_id = p.order_id;
    s = h.next_serial();
    plain = make_cpl(s, 1, 7'h20, 4);
    ro_cpl.dest = 4;
    io_cpl.dest = 4;
    ido_other.dest = 4;
    ido_same.dest = 4;
    plain.dest = 4;
    h.send(ro_cpl, 2);
    h.send(io_cpl, 2);
    h.send(ido_other, 2);
    h.send(ido_same, 2);
    h.send(plain, 2);
    repeat (300) @(posedge clk);
    if (still_queued(4, ro_cpl)) h.fail("relaxed-ordering completion did not pass");
    if (still_queued(4, io_cpl)) h.fail("configuration write completion did not pass");
    if (still_queued(4, ido_other)) h.fail("id-based ordering read with another id did not pass");
    if (!still_queued(4, ido_same)) h.fail("id-based ordering read passed a write with its own id");
    if (!still_queued(4, plain)) h.fail("strict completion passed the posted write");
    release_posted(4);
    h.check_returns();
  endtask

  // continuation cells cross without credits of their own
  task automatic t_continuation();
    voq_tlp big;
    voq_tlp second;
    int s;
    h.auto_return = 0;
    h.mps[7] = MPS_512;
    repeat (8) @(posedge clk);
    h.set_credits(7, CLS_P, 1, 32);
    s = h.next_serial();
    big = make_mwr(s, addr_of(s), 128);
    big.dest = 7;
    s = h.next_serial();
    second = make_mwr(s, addr_of(s), 128);
    second.dest = 7;
    h.send(big);
    h.send(second);
    repeat (300) @(posedge clk);
    if (still_queued(7, big)) h.fail("first write did not complete on its own reservation");
    if (!still_queued(7, second)) h.fail("second write went without credits");
    h.give_credits(7, CLS_P, 1, 32);
    h.wait_drained();
    h.auto_return = 1;
    h.check_returns();
  endtask

  // a head starved of credits claims the class, and another input's claim holds it off
  task automatic t_claim();
    voq_tlp big;
    int s;
    int start;
    h.auto_return = 0;
    h.claim_wait  = 6;
    h.set_credits(2, CLS_P, 8, 8);
    s = h.next_serial();
    big = make_mwr(s, addr_of(s), 64);
    big.dest = 2;
    h.send(big);
    start = h.cycle;
    repeat (80) @(posedge clk);
    if (h.claim_first < 0) h.fail("no claim after the claim wait");
    else if (h.claim_first - start < 4 * 6 || h.claim_first - start > 4 * 9) begin
      h.fail($sformatf("claim %0d cycles after the head arrived", h.claim_first - start));
    end
    @(negedge clk);
    h.claim_valid[2][CLS_P] = 1;
    h.claim_src[2][CLS_P]   = 6;
    h.give_credits(2, CLS_P, 64, 1024);
    repeat (100) @(posedge clk);
    if (!still_queued(2, big)) h.fail("write took a class claimed by another input");
    @(negedge clk);
    h.claim_src[2][CLS_P] = PORT;
    h.wait_drained();
    @(negedge clk);
    h.claim_valid[2][CLS_P] = 0;
    h.auto_return = 1;
    h.check_returns();
  endtask

  // a claimant whose credits came back keeps its claim until its head is granted
  task automatic t_claim_until_grant();
    voq_tlp read;
    int s;
    h.auto_return = 0;
    h.claim_wait  = 6;
    h.set_credits(2, CLS_NP, 0, 0);
    s = h.next_serial();
    read = make_mrd(s, addr_of(s), 2);
    read.dest = 2;
    h.send(read);
    repeat (80) @(posedge clk);
    if (!h.claim_req[2][CLS_NP]) h.fail("no claim after the claim wait");

    // the egress grants the claim, and the scheduler matches nothing toward port 2
    @(negedge clk);
    h.claim_valid[2][CLS_NP] = 1;
    h.claim_src[2][CLS_NP]   = PORT;
    h.grant_mask[2]          = 0;
    h.give_credits(2, CLS_NP, 8, 0);
    for (int n = 0; n < 160; n++) begin
      @(posedge clk);
      if (!h.claim_req[2][CLS_NP]) begin
        h.fail($sformatf("claim dropped %0d cycles after the credits returned", n));
        break;
      end
    end
    if (!still_queued(2, read)) h.fail("read left while no grant was given");

    h.grant_mask[2] = 1;
    h.wait_drained();
    if (h.claim_req[2][CLS_NP]) h.fail("claim still raised after its head crossed");
    @(negedge clk);
    h.claim_valid[2][CLS_NP] = 0;
    h.auto_return = 1;
    h.check_returns();
  endtask

  // a head stuck on credits reports the stall once, against its egress port
  task automatic t_credit_stall();
    voq_tlp big;
    int s;
    int start;
    h.auto_return = 0;
    h.stall_limit = 5;
    h.set_credits(4, CLS_P, 8, 8);
    s = h.next_serial();
    big = make_mwr(s, addr_of(s), 64);
    big.dest = 4;
    h.send(big);
    start = h.cycle;
    repeat (120) @(posedge clk);
    if (h.stall_first < 0) h.fail("no credit stall report");
    else if (h.stall_port != 4) h.fail($sformatf("stall reported against port %0d", h.stall_port));
    else if (h.stall_first - start < 4 * 5 || h.stall_first - start > 4 * 8) begin
      h.fail($sformatf("stall %0d cycles after the head arrived", h.stall_first - start));
    end
    if (h.stall_events != 1) h.fail($sformatf("%0d stall reports for one head", h.stall_events));
    h.give_credits(4, CLS_P, 64, 1024);
    h.wait_drained();
    h.auto_return = 1;
    h.check_returns();
  endtask

  // A partner at MPS 128 that advertised PH 1 and PD 8 takes a 512-byte write
  // as four pieces, each reserving its own credits.
  task automatic t_head_split();
    voq_tlp big;
    int s;
    int made;
    h.blocked[1] = 1;
    repeat (4) @(posedge clk);
    h.set_credits(1, CLS_P, 1, 8);
    h.mps[1] = MPS_128;
    @(negedge clk);
    h.blocked[1] = 0;
    repeat (4) @(posedge clk);
    made = h.pieces_made;
    s = h.next_serial();
    big = make_mwr(s, addr_of(s), 128);
    big.dest = 1;
    h.send(big);
    h.wait_drained(3000);
    if (h.pieces_made - made != 4)
      h.fail($sformatf("%0d pieces, 4 expected", h.pieces_made - made));
    h.check_returns();
  endtask

  // Writes of 512 bytes four bytes past a 128-byte boundary become five
  // pieces at MPS 128, and return exactly PH 1 and PD 32 each.
  task automatic t_split_write();
    int made;
    int hdr_before;
    int data_before;
    h.mps[5] = MPS_128;
    for (int n = 0; n < 2; n++) begin
      voq_tlp big;
      int s = h.next_serial();
      longint base = (n == 0) ? addr_of(s) : 64'h0000_0001_0000_0000 + addr_of(s);
      made = h.pieces_made;
      hdr_before = h.returned_hdr[CLS_P];
      data_before = h.returned_data[CLS_P];
      big = make_mwr(s, base + 4, 128);
      big.dest = 5;
      h.send(big);
      h.wait_drained(3000);
      h.check_returns();
      if (h.pieces_made - made != 5) begin
        h.fail($sformatf("%0d pieces, 5 expected", h.pieces_made - made));
      end
      if (h.returned_hdr[CLS_P] - hdr_before != 1 || h.returned_data[CLS_P] - data_before != 32) begin
        h.fail($sformatf(
               "pieces returned PH %0d PD %0d for PH 1 PD 32 consumed",
               h.returned_hdr[CLS_P] - hdr_before,
               h.returned_data[CLS_P] - data_before
               ));
      end
    end
  endtask

  // Completions cut at the completion boundary carry the byte count still to
  // come and the lower address of their first byte.
  task automatic t_split_completion();
    int made;
    int cases = 0;
    int expect_pieces = 0;
    // the worked example of the interface specification, 512 bytes at lower
    // address 66h with byte count 2000, MPS 128 and RCB 64
    int example_size[5] = '{92, 128, 128, 128, 36};
    int example_lower[5] = '{'h66, 'h40, 'h40, 'h40, 'h40};
    int example_count[5] = '{2000, 1910, 1782, 1654, 1526};
    begin
      voq_tlp c;
      voq_tlp pieces[$];
      int s = h.next_serial();
      h.mps[5] = MPS_128;
      h.rcb128[5] = 0;
      c = make_cpl(s, 128, 7'h66, 2000);
      c.dest = 5;
      split_tlp(c, 128, 64, pieces);
      if (pieces.size() != 5) h.fail($sformatf("example completion in %0d pieces", pieces.size()));
      foreach (pieces[k]) begin
        if (k < 5 && (4 * pieces[k].length_dw() != example_size[k] ||
                      (pieces[k].bytes[11] & 8'h7F) != example_lower[k] ||
                      {pieces[k].bytes[6][3:0], pieces[k].bytes[7]} != 12'(example_count[k]))) begin
          h.fail($sformatf(
                 "example piece %0d: %0d bytes, lower address %0h, byte count %0d",
                 k,
                 4 * pieces[k].length_dw(),
                 pieces[k].bytes[11],
                 {
                   pieces[k].bytes[6][3:0], pieces[k].bytes[7]
                 }
                 ));
        end
      end
      h.send(c);
      h.wait_drained(3000);
    end
    h.mps[5] = MPS_128;
    h.mps[6] = MPS_256;
    for (int n = 0; n < 12; n++) begin
      voq_tlp c;
      voq_tlp pieces[$];
      int s = h.next_serial();
      int j = (n % 3 == 2) ? 6 : 5;
      int len = 48 + 16 * (n % 6);
      bit [6:0] lower = 7'(8'h26 + 8'(12 * n));
      h.rcb128[j] = n % 2;
      c = make_cpl(s, len, lower, 2000 - 4 * n);
      c.dest = j;
      split_tlp(c, split_bytes(h.mps[j]), h.rcb128[j] ? 128 : 64, pieces);
      expect_pieces += pieces.size();
      if (pieces.size() > 1) cases++;
      made = h.pieces_made;
      h.send(c);
    end
    h.wait_drained(5000);
    if (cases < 8) h.fail("too few completions were split");
    h.check_returns();
  endtask

  // A write with a digest is never split, so it keeps its ecrc and reaches
  // the egress whole.
  task automatic t_split_digest();
    voq_tlp big;
    int s;
    int made;
    h.mps[2] = MPS_128;
    made = h.pieces_made;
    s = h.next_serial();
    big = make_mwr(s, addr_of(s) + 4, 128, 0, 0, 1);
    big.dest = 2;
    h.send(big);
    h.wait_drained(3000);
    if (h.pieces_made - made != 1) h.fail("a tlp with a digest was split");
    h.check_returns();
  endtask

  // Many split writes, then a burst of one-cell writes up to the advertised
  // header credits with grants held, and the returns equal what was consumed.
  task automatic t_split_credit_burst();
    h.mps[4] = MPS_128;
    h.mps[5] = MPS_256;
    for (int n = 0; n < 40; n++) begin
      voq_tlp big;
      int s = h.next_serial();
      big = make_mwr(s, ((n % 2) ? 64'h0000_0002_0000_0000 : 0) + addr_of(s) + 4 * (1 + n % 31),
                     96 + n % 33);
      big.dest = 4 + n % 2;
      h.send(big);
    end
    h.wait_drained();
    h.check_returns();
    h.grant_enable = 0;
    for (int n = 0; n < ADV_PH; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_mwr(s, addr_of(s), 13);
      t.dest = n % NUM_PORTS;
      h.send(t);
    end
    repeat (20) @(posedge clk);
    h.grant_enable = 1;
    h.wait_drained();
    h.check_returns();
    h.check_discards();
  endtask

  // A write toward port j whose first payload dword sits dw dwords past a
  // 4 KB boundary, with a four-dword header when four is set.
  function automatic voq_tlp write_at(int j, int dw, int len, bit four);
    voq_tlp t;
    int s = h.next_serial();
    t = make_mwr(s, (four ? 64'h0000_0003_0000_0000 : 0) + addr_of(s) + 4 * dw, len);
    t.dest = j;
    return t;
  endfunction

  function automatic voq_tlp cpl_at(int j, bit [6:0] lower, int len);
    voq_tlp t;
    int s = h.next_serial();
    t = make_cpl(s, len, lower, 4 * len + 256 + 4 * (s % 64));
    t.dest = j;
    return t;
  endfunction

  // Writes and completions that split at every dword offset from a piece
  // boundary, toward MPS 128 with RCB 64 and MPS 256 with RCB 128, each
  // followed by gap idle cycles. Lengths step through every remainder of a
  // beat so that pieces end at every dword of a beat, and writes come with
  // both header sizes.
  task automatic split_alignments(int gap);
    int made = h.pieces_made;
    int tlps = 0;
    h.mps[5] = MPS_128;
    h.rcb128[5] = 0;
    h.mps[6] = MPS_256;
    h.rcb128[6] = 1;
    for (int j = 5; j <= 6; j++) begin
      int piece_dw = (j == 5) ? 32 : 64;
      for (int dw = 0; dw < piece_dw; dw++) begin
        int len = (dw % 2 == 0) ? 128 : piece_dw + 1 + (dw * 5) % (128 - piece_dw);
        h.send(write_at(j, dw, len, 0), gap);
        h.send(write_at(
               j, dw, (dw % 2 == 1) ? 128 : piece_dw + 1 + (dw / 2) * 5 % (128 - piece_dw), 1),
               gap);
        h.send(cpl_at(j, 7'(4 * (dw % 32) + dw / 32 + (dw % 3)), len - 1 - dw % 7), gap);
        tlps += 3;
      end
    end
    h.wait_drained(60000);
    $display("%0d tlps became %0d pieces, %0d beats lost", tlps, h.pieces_made - made,
             h.lost_beats);
    if (h.pieces_made - made < 2 * tlps) h.fail("too few pieces for the alignments");
    h.check_returns();
    h.check_discards();
  endtask

  task automatic t_split_align_link();
    h.set_feed(FEED_LINK);
    split_alignments(0);
  endtask

  // Each tlp arrives at one beat per cycle, followed by the idle time that
  // the link would have needed for it.
  task automatic t_split_align_beat();
    h.set_feed(FEED_BEAT);
    split_alignments(40);
  endtask

  // Short split writes each followed at once, or a few cycles later, by an
  // unsplit write toward another port, whose beats must all arrive. The link
  // leaves an idle gap after each pair when it is fed one beat per cycle.
  task automatic split_followers(int idle);
    int after[4] = '{0, 1, 7, 3};
    h.mps[1] = MPS_128;
    h.mps[2] = MPS_128;
    h.mps[3] = MPS_512;
    h.mps[6] = MPS_512;
    foreach (after[n]) begin
      // 196 bytes at 3C8h in pieces of 56, 128 and 12, then 164 bytes
      h.send(write_at(1, 'h3C8 / 4, 49, n % 2), after[n]);
      h.send(write_at(6, 5, 41, 0), idle);
      // 184 bytes in pieces of 56 and 128, then 112 and 64 bytes
      h.send(write_at(2, 'h3C8 / 4, 46, 0), after[n]);
      h.send(write_at(3, 9, 28, n % 2), idle);
      h.send(write_at(2, 'h3C8 / 4, 46, 1), after[n]);
      h.send(write_at(3, 2, 16, 0), idle);
      // a completion in pieces of 124 and 72 bytes, then a short one
      h.send(cpl_at(2, 7'h44, 49), after[n]);
      h.send(cpl_at(6, 7'h10, 41), idle);
    end
    h.wait_drained(20000);
    h.check_returns();
    h.check_discards();
  endtask

  task automatic t_split_follow_link();
    h.set_feed(FEED_LINK);
    split_followers(0);
  endtask

  task automatic t_split_follow_beat();
    h.set_feed(FEED_BEAT);
    split_followers(40);
  endtask

  // A split write that the link cuts short with a new start is dropped as
  // bad and settles no credits. Its replay is split and returns PH 1 and the
  // data credits of its own length.
  task automatic t_split_cut_replay();
    h.set_feed(FEED_LINK);
    h.mps[2] = MPS_128;
    for (int len = 33; len <= 35; len++) begin
      for (int cut = 1; cut <= 4; cut++) begin
        voq_tlp whole;
        voq_tlp part;
        int hdr_before = h.returned_hdr[CLS_P];
        int data_before = h.returned_data[CLS_P];
        whole = write_at(2, 32 * (len - 32), len, cut % 2);
        part = new();
        part.serial = whole.serial;
        part.kind = whole.kind;
        part.cls = whole.cls;
        part.dest = whole.dest;
        part.good = 0;
        // the copy that was cut ends with a closing beat that has good 0
        for (int k = 0; k < 16 * cut + 4; k++) part.bytes.push_back(whole.bytes[k]);
        h.send(part);
        h.send(whole);
        h.wait_drained(3000);
        h.check_returns();
        if (h.returned_hdr[CLS_P] - hdr_before != 1 ||
            h.returned_data[CLS_P] - data_before != (len + 3) / 4) begin
          h.fail($sformatf(
                 "replay of %0d dwords returned PH %0d PD %0d",
                 len,
                 h.returned_hdr[CLS_P] - hdr_before,
                 h.returned_data[CLS_P] - data_before
                 ));
        end
      end
    end
    h.check_discards();
  endtask

  // A split tlp in a stream is a write with a three- or four-dword header or
  // a completion. Its offset is the dword of its start past a 4 KB boundary,
  // or for a completion the dword of its lower address.
  typedef enum int {
    SPLIT_WRITE3,
    SPLIT_WRITE4,
    SPLIT_CPL
  } split_kind_e;

  function automatic voq_tlp split_copy(split_kind_e kind, int j, int dw, int len);
    if (kind == SPLIT_CPL) return cpl_at(j, 7'(4 * dw), len);
    return write_at(j, dw, len, kind == SPLIT_WRITE4);
  endfunction

  // Pieces of a split tlp counted apart from the scoreboard's model. The
  // first piece of a write ends at a multiple of the mps, that of a
  // completion at the last boundary within one mps of its start.
  function automatic int piece_count(split_kind_e kind, int mps_dw, int rcb_dw, int dw, int len);
    int first = mps_dw - dw % ((kind == SPLIT_CPL) ? rcb_dw : mps_dw);
    if (len <= mps_dw) return 1;
    return 1 + (len - first + mps_dw - 1) / mps_dw;
  endfunction

  // outputs at MPS 128 of the split streams, and a third one
  localparam int STREAM_RCB64 = 5;
  localparam int STREAM_RCB128 = 6;
  localparam int STREAM_OTHER = 2;

  // Copies of one split tlp back to back at the Gen3 x4 rate, optionally each
  // followed by a one-beat read toward the same output and a two-beat write
  // toward another. Every copy must arrive as the given number of pieces.
  task automatic split_stream(split_kind_e kind, int j, int dw, int len, int pieces, bit read = 0,
                              bit write = 0);
    voq_tlp stream[$];
    int delivered = h.delivered;
    int copies = 30;
    string between = "";
    if (read) between = {between, ", reads"};
    if (write) between = {between, ", writes"};
    for (int n = 0; n < copies; n++) begin
      stream.push_back(split_copy(kind, j, dw, len));
      if (read) begin
        int s = h.next_serial();
        voq_tlp r = make_mrd(s, addr_of(s), 1 + s % 8);
        r.dest = j;
        stream.push_back(r);
      end
      if (write) stream.push_back(write_at(STREAM_OTHER, 0, 5, 0));
    end
    h.skid_peak = 0;
    send_stream(stream, 0);
    h.wait_drained();
    $display("%s of %0d bytes at %0h toward %0d%s: %0d tlps and pieces delivered, skid peak %0d",
             kind.name(), 4 * len, 4 * dw, j, between, h.delivered - delivered, h.skid_peak);
    if (h.delivered - delivered != copies * (pieces + int'(read) + int'(write))) begin
      h.fail($sformatf(
             "%0d tlps delivered, %0d expected",
             h.delivered - delivered,
             copies * (pieces + int'(read) + int'(write))
             ));
    end
  endtask

  // Streams of the shortest tlps that split into three pieces at MPS 128,
  // whose split path comes closest to the link rate.
  task automatic t_split_stream_link();
    h.set_feed(FEED_LINK);
    h.mps[STREAM_RCB64] = MPS_128;
    h.rcb128[STREAM_RCB64] = 0;
    h.mps[STREAM_RCB128] = MPS_128;
    h.rcb128[STREAM_RCB128] = 1;

    // writes at 7Ch, 78h and 74h in pieces of 4 to 12 bytes, 128 and the rest
    split_stream(SPLIT_WRITE4, STREAM_RCB64, 31, 34, 3);
    split_stream(SPLIT_WRITE3, STREAM_RCB64, 31, 34, 3);
    split_stream(SPLIT_WRITE3, STREAM_RCB64, 31, 35, 3);
    split_stream(SPLIT_WRITE3, STREAM_RCB64, 31, 40, 3);
    split_stream(SPLIT_WRITE4, STREAM_RCB64, 30, 35, 3);
    split_stream(SPLIT_WRITE4, STREAM_RCB64, 29, 36, 3);

    // Completions at lower address 7Ch. RCB 128 cuts them as the writes, and
    // RCB 64 ends the first piece 68 bytes in.
    split_stream(SPLIT_CPL, STREAM_RCB128, 31, 34, 3);
    split_stream(SPLIT_CPL, STREAM_RCB128, 31, 35, 3);
    split_stream(SPLIT_CPL, STREAM_RCB128, 31, 40, 3);
    split_stream(SPLIT_CPL, STREAM_RCB64, 31, 34, 2);
    split_stream(SPLIT_CPL, STREAM_RCB64, 31, 40, 2);
    split_stream(SPLIT_CPL, STREAM_RCB64, 31, 50, 3);
    split_stream(SPLIT_CPL, STREAM_RCB64, 31, 51, 3);

    // split tlps between short unsplit ones
    split_stream(SPLIT_WRITE3, STREAM_RCB64, 31, 35, 3, 1, 0);
    split_stream(SPLIT_WRITE3, STREAM_RCB64, 31, 35, 3, 0, 1);
    split_stream(SPLIT_WRITE3, STREAM_RCB64, 31, 35, 3, 1, 1);
    split_stream(SPLIT_WRITE4, STREAM_RCB64, 31, 34, 3, 1, 1);
    split_stream(SPLIT_CPL, STREAM_RCB128, 31, 35, 3, 1, 1);
    h.check_returns();
    h.check_discards();
  endtask

  // The sweep streams six copies of each tlp and starts a stream only while
  // the store holds 24 pieces or fewer, as the ingress credits would hold the
  // link partner back.
  localparam int SWEEP_COPIES = 6;
  localparam int SWEEP_BACKLOG = 24;
  localparam int SWEEP_LONG = 200;
  localparam int SWEEP_WATCHDOG = 4000000;

  // outputs by mps (128, 256) and completion boundary (64, 128)
  localparam int SWEEP_OUTPUT[2][2] = '{'{5, 6}, '{1, 2}};

  int sweep_streams = 0;
  int sweep_pieces = 0;
  int sweep_peak = 0;
  string sweep_worst = "";

  task automatic sweep_stream(split_kind_e kind, int mps_dw, int rcb_dw, int dw, int len);
    int j = SWEEP_OUTPUT[mps_dw/64][rcb_dw/32];
    voq_tlp stream[$];
    for (int n = 0; n < SWEEP_COPIES; n++) stream.push_back(split_copy(kind, j, dw, len));
    while (h.pending_total() > SWEEP_BACKLOG) @(posedge clk);
    h.skid_peak = 0;
    send_stream(stream, 0, 0);
    repeat (2) @(posedge clk);
    sweep_streams++;
    sweep_pieces += SWEEP_COPIES * piece_count(kind, mps_dw, rcb_dw, dw, len);
    if (h.skid_peak > sweep_peak) begin
      sweep_peak  = h.skid_peak;
      sweep_worst = $sformatf("%s of %0d bytes at %0h", kind.name(), 4 * len, 4 * dw);
    end
  endtask

  // Every length from MPS + 1 DW to 2 x MPS + 8 DW that the ingress accepts
  // (512 bytes at most), at MPS 128 and 256, as writes with both header
  // sizes and completions at both boundaries. Every offset within the mps
  // is taken at MPS 128 (every lower address for completions). At MPS 256 a
  // quarter of them are, those equal modulo 4 to the length in dwords over
  // 4, so every offset and every pairing of offset and length modulo 4
  // occurs. Random longer tlps at MPS 128 follow. No length splits at MPS 512.
  task automatic t_split_stream_sweep();
    int made = h.pieces_made;
    int delivered = h.delivered;
    int largest = 0;
    watchdog_cycles = SWEEP_WATCHDOG;
    h.set_feed(FEED_LINK);
    for (int m = 0; m < 2; m++) begin
      for (int r = 0; r < 2; r++) begin
        h.mps[SWEEP_OUTPUT[m][r]] = (m == 0) ? MPS_128 : MPS_256;
        h.rcb128[SWEEP_OUTPUT[m][r]] = 1'(r);
      end
    end

    for (int m = 0; m < 2; m++) begin
      int mps_dw = 32 << m;
      for (int group = 0; group < 4; group++) begin
        split_kind_e kind = (group < 2) ? split_kind_e'(group) : SPLIT_CPL;
        int rcb_dw = (group == 3) ? 32 : 16;
        int offsets = (kind == SPLIT_CPL) ? 32 : mps_dw;
        int first_stream = sweep_streams;
        sweep_peak  = 0;
        sweep_worst = "";
        for (
            int len = mps_dw + 1; len <= 2 * mps_dw + 8 && len <= MAX_PAYLOAD_BYTES / 4; len++
        ) begin
          for (int dw = 0; dw < offsets; dw++) begin
            if (m == 1 && dw % 4 != len / 4 % 4) continue;
            sweep_stream(kind, mps_dw, rcb_dw, dw, len);
          end
        end
        $display("MPS %0d %s%s: %0d streams, skid peak %0d, first reached by %s", 4 * mps_dw,
                 kind.name(), (kind == SPLIT_CPL) ? $sformatf(" RCB %0d", 4 * rcb_dw) : "",
                 sweep_streams - first_stream, sweep_peak, sweep_worst);
        if (sweep_peak > largest) largest = sweep_peak;
      end
    end

    begin
      int first_stream = sweep_streams;
      sweep_peak  = 0;
      sweep_worst = "";
      for (int n = 0; n < SWEEP_LONG; n++) begin
        int group = $urandom % 4;
        split_kind_e kind = (group < 2) ? split_kind_e'(group) : SPLIT_CPL;
        sweep_stream(kind, 32, (group == 3) ? 32 : 16, $urandom % 32,
                     73 + $urandom % (MAX_PAYLOAD_BYTES / 4 - 72));
      end
      $display("MPS 128 random longer: %0d streams, skid peak %0d, first reached by %s",
               sweep_streams - first_stream, sweep_peak, sweep_worst);
      if (sweep_peak > largest) largest = sweep_peak;
    end

    h.wait_drained(100000);
    $display(
        "%0d streams, %0d pieces expected, %0d made by the model, %0d delivered, %0d beats lost, skid peak %0d",
        sweep_streams, sweep_pieces, h.pieces_made - made, h.delivered - delivered, h.lost_beats,
        largest);
    if (h.pieces_made - made != sweep_pieces || h.delivered - delivered != sweep_pieces) begin
      h.fail("pieces delivered differ from the count of the splitting rules");
    end
    h.check_returns();
    h.check_discards();
  endtask

  // A run of dllps or 12-byte tlps, which the stream carries slower than the
  // link, leaves link data held in the physical layer, which then presents
  // the split tlps behind the run one beat per cycle until it has caught up.
  localparam int HOLD_COPIES = 30;
  localparam int HOLD_SWEEP_DLLPS = 166;
  localparam int HOLD_SWEEP_COPIES = 10;

  function automatic void push_dllps(ref voq_tlp stream[$], input int count);
    repeat (count) stream.push_back(make_dllp());
  endfunction

  function automatic void push_short(ref voq_tlp stream[$], input int count);
    int outputs[5] = '{0, 1, 2, 4, 7};
    for (int n = 0; n < count; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = (n % 2 == 0) ? make_mrd(s, addr_of(s), 1) : make_cpl(s, 0, 7'h00, 4);
      t.relaxed = t.cls == CLS_CPL;
      t.dest = outputs[n%5];
      stream.push_back(t);
    end
  endfunction

  // a lead of dllps or short tlps, then copies of one split tlp, all queued at once
  task automatic hold_stream(string lead, int dllps, int shorts, split_kind_e kind, int j, int dw,
                             int len, int copies, int pieces, bit report);
    voq_tlp stream[$];
    int delivered = h.delivered;
    push_dllps(stream, dllps);
    push_short(stream, shorts);
    for (int n = 0; n < copies; n++) stream.push_back(split_copy(kind, j, dw, len));
    h.skid_peak = 0;
    h.hold_peak = 0;
    send_stream(stream, 0, report);
    if (!report) return;
    h.wait_drained();
    $display("%s, then %0d %s of %0d bytes at %0h toward %0d: hold peak %0d bytes, skid peak %0d",
             lead, copies, kind.name(), 4 * len, 4 * dw, j, h.hold_peak / 1000, h.skid_peak);
    if (h.delivered - delivered != shorts + copies * pieces) begin
      h.fail($sformatf(
             "%0d tlps delivered, %0d expected", h.delivered - delivered, shorts + copies * pieces
             ));
    end
  endtask

  task automatic hold_outputs();
    h.mps[STREAM_RCB64] = MPS_128;
    h.rcb128[STREAM_RCB64] = 0;
    h.mps[STREAM_RCB128] = MPS_128;
    h.rcb128[STREAM_RCB128] = 1;
  endtask

  // 140-byte writes at 7Ch with both header sizes and 140-byte completions
  // at Lower Address 7Ch and RCB 128, each in pieces of 4, 128 and 8 bytes
  task automatic hold_runs(int dllps, int shorts);
    string lead = $sformatf("%0d 12-byte tlps", shorts);
    if (dllps != 0) lead = $sformatf("%0d dllps", dllps);
    h.set_feed(FEED_HOLD);
    hold_outputs();
    hold_stream(lead, dllps, shorts, SPLIT_WRITE3, STREAM_RCB64, 31, 35, HOLD_COPIES, 3, 1);
    hold_stream(lead, dllps, shorts, SPLIT_WRITE4, STREAM_RCB64, 31, 35, HOLD_COPIES, 3, 1);
    hold_stream(lead, dllps, shorts, SPLIT_CPL, STREAM_RCB128, 31, 35, HOLD_COPIES, 3, 1);
    h.feed = FEED_READY;
    h.check_returns();
    h.check_discards();
  endtask

  // Every split tlp of split_stream_sweep at MPS 128, ten copies each, behind
  // 166 dllps, which fill the hold to 382.5 bytes. Ten copies outlast the
  // hold, and at MPS 256 and for longer tlps the split path adds fewer
  // cycles per beat.
  task automatic t_hold_split_sweep();
    int made = h.pieces_made;
    int delivered = h.delivered;
    int largest = 0;
    int hold_largest = 0;
    string worst = "";
    watchdog_cycles = SWEEP_WATCHDOG;
    h.set_feed(FEED_HOLD);
    h.mps[SWEEP_OUTPUT[0][0]] = MPS_128;
    h.rcb128[SWEEP_OUTPUT[0][0]] = 0;
    h.mps[SWEEP_OUTPUT[0][1]] = MPS_128;
    h.rcb128[SWEEP_OUTPUT[0][1]] = 1;
    for (int group = 0; group < 4; group++) begin
      split_kind_e kind = (group < 2) ? split_kind_e'(group) : SPLIT_CPL;
      int rcb_dw = (group == 3) ? 32 : 16;
      int j = SWEEP_OUTPUT[0][rcb_dw/32];
      int peak = 0;
      string first = "";
      int streams = 0;
      for (int len = 33; len <= 72; len++) begin
        for (int dw = 0; dw < 32; dw++) begin
          while (h.pending_total() > SWEEP_BACKLOG) @(posedge clk);
          hold_stream("", HOLD_SWEEP_DLLPS, 0, kind, j, dw, len, HOLD_SWEEP_COPIES, 0, 0);
          streams++;
          sweep_pieces += HOLD_SWEEP_COPIES * piece_count(kind, 32, rcb_dw, dw, len);
          if (h.hold_peak > hold_largest) hold_largest = h.hold_peak;
          if (h.skid_peak > peak) begin
            peak  = h.skid_peak;
            first = $sformatf("%s of %0d bytes at %0h", kind.name(), 4 * len, 4 * dw);
          end
        end
      end
      $display("MPS 128 %s%s: %0d streams, skid peak %0d, first reached by %s", kind.name(),
               (kind == SPLIT_CPL) ? $sformatf(" RCB %0d", 4 * rcb_dw) : "", streams, peak, first);
      if (peak > largest) begin
        largest = peak;
        worst   = first;
      end
    end
    h.wait_drained(100000);
    h.feed = FEED_READY;
    $display(
        "%0d pieces expected, %0d made by the model, %0d delivered, %0d beats lost, hold peak %0d bytes, skid peak %0d by %s",
        sweep_pieces, h.pieces_made - made, h.delivered - delivered, h.lost_beats,
        hold_largest / 1000, largest, worst);
    if (h.pieces_made - made != sweep_pieces || h.delivered - delivered != sweep_pieces) begin
      h.fail("pieces delivered differ from the count of the splitting rules");
    end
    h.check_returns();
    h.check_discards();
  endtask

  // credits of committed, diverted and flushed tlps all come back
  task automatic t_credit_return_idle();
    for (int n = 0; n < 200; n++) begin
      voq_tlp t;
      t = random_tlp($urandom % NUM_PORTS, 64);
      t.good = ($urandom % 8) != 0;
      h.send(t);
      if (n == 100) begin
        h.grant_mask[6] = 0;
      end
    end
    h.flush(6, 0);
    for (int n = 0; n < 20; n++) begin
      voq_tlp t;
      t = random_tlp(6, 16);
      h.send(t);
    end
    @(negedge clk);
    h.grant_mask[6] = 1;
    h.blocked[6] = 0;
    h.wait_drained();
    h.check_returns();
    h.check_discards();
  endtask

  // flush toward a port, with requests turned into unsupported request completions
  task automatic t_flush();
    h.grant_mask[4] = 0;
    h.grant_mask[PORT] = 0;
    for (int n = 0; n < 6; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_mwr(s, addr_of(s), 2);
      t.dest = PORT;
      h.send(t);
    end
    for (int n = 0; n < 60; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      case (n % 6)
        0: t = make_mwr(s, addr_of(s), 1 + $urandom % 100);
        1:
        t = make_mrd(s, addr_of(s) + 4 * ($urandom % 32), 1 + $urandom % 8, 4'($urandom),
                     4'($urandom));
        2: t = make_mrd(s, addr_of(s) + 4, 1, 4'b0110, 4'h0);
        3: t = make_cfg(s, n % 4 == 3, 8'h05);
        4: t = make_iowr(s);
        default: t = make_cpl(s, 1 + $urandom % 20, 7'($urandom), 80);
      endcase
      t.dest = 4;
      h.send(t);
      if (n % 7 == 0) begin
        t = random_tlp(1, 16);
        h.send(t);
      end
    end
    repeat (100) @(posedge clk);
    h.flush(4, 0);

    // requests toward the blocked port meet the same fate on arrival
    for (int n = 0; n < 12; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = (n % 2 == 0) ? make_mrd(s, addr_of(s), 4) : make_mwr(s, addr_of(s), 3);
      t.dest = 4;
      h.send(t, 1);
    end
    h.grant_mask[PORT] = 1;
    h.grant_mask[4] = 1;
    @(negedge clk);
    h.blocked[4] = 0;
    h.wait_drained();
    for (int n = 0; n < 20; n++) h.send(random_tlp(4, 32));
    h.wait_drained();
    h.check_returns();
    h.check_discards();
  endtask

  // Reads with and without IDO toward port 4, turned into UR completions by
  // a flush and at the verdict. Their IDO is set only when the read had IDO
  // and IDO Completion Enable of this input's port is set.
  task automatic t_ur_ido();
    for (int enable = 0; enable < 2; enable++) begin
      int earlier[2][2];
      h.ido_cpl_en[PORT] = 1'(enable);
      earlier = h.converted_ido;
      h.grant_mask[4] = 0;
      for (int n = 0; n < 8; n++) begin
        int s = h.next_serial();
        voq_tlp t = make_mrd(s, addr_of(s), 1 + n, 4'hF, 4'hF, n % 2 == 0);
        t.ido  = n % 2 == 0;
        t.dest = 4;
        h.send(t);
      end
      repeat (100) @(posedge clk);
      h.flush(4, 0);
      for (int n = 0; n < 8; n++) begin
        int s = h.next_serial();
        voq_tlp t = make_mrd(s, addr_of(s), 1 + n, 4'hF, 4'hF, n % 2 == 0);
        t.ido  = n % 2 == 0;
        t.dest = 4;
        h.send(t, 1);
      end
      h.grant_mask[4] = 1;
      @(negedge clk);
      h.blocked[4] = 0;
      h.wait_drained();
      for (int verdict = 0; verdict < 2; verdict++) begin
        int set = h.converted_ido[verdict][1] - earlier[verdict][1];
        int clear = h.converted_ido[verdict][0] - earlier[verdict][0];
        if (set != 4 * enable || clear != 8 - 4 * enable) begin
          h.fail($sformatf(
                 "%s with enable %0d: %0d UR completions with IDO and %0d without",
                 verdict ? "verdict" : "flush",
                 enable,
                 set,
                 clear
                 ));
        end
      end
    end
    h.check_returns();
    h.check_discards();
  endtask

  // Completions toward port 5 are reported as queued, those toward port 4
  // while it is blocked as dropped, each once with its own header, and the
  // flush toward port 4 reports its end once.
  task automatic t_cpl_report();
    int queued [$];
    int dropped[$];
    h.grant_mask[4] = 0;
    for (int n = 0; n < 6; n++) begin
      int s = h.next_serial();
      voq_tlp t = make_mwr(s, addr_of(s), 2);
      t.dest = 4;
      h.send(t);
    end
    for (int n = 0; n < 10; n++) begin
      int s = h.next_serial();
      voq_tlp t = make_cpl(s, n % 3 == 0 ? 0 : 1 + n, 7'(4 * n), 4 + 4 * n);
      t.dest = 5;
      h.send(t);
      queued.push_back(s);
    end
    repeat (100) @(posedge clk);
    h.flush(4, 0);
    for (int n = 0; n < 6; n++) begin
      int s = h.next_serial();
      voq_tlp t = make_cpl(s, n, 7'(n), 4 * n + 4);
      t.dest = 4;
      h.send(t, 1);
      dropped.push_back(s);
    end
    h.grant_mask[4] = 1;
    @(negedge clk);
    h.blocked[4] = 0;
    h.wait_drained();
    if (h.kept_serials != queued) begin
      h.fail($sformatf(
             "%0d completions reported queued, %0d sent", h.kept_serials.size(), queued.size()));
    end
    if (h.dropped_serials != dropped) begin
      h.fail($sformatf(
             "%0d completions reported dropped, %0d sent toward the blocked port",
             h.dropped_serials.size(),
             dropped.size()
             ));
    end
    foreach (h.kept_dests[k]) begin
      if (h.kept_dests[k] != 5) h.fail($sformatf("completion queued toward %0d", h.kept_dests[k]));
    end
    foreach (h.flush_ends[j]) begin
      if (h.flush_ends[j] != (j == 4))
        h.fail($sformatf("%0d flush ends toward %0d", h.flush_ends[j], j));
    end
    h.check_returns();
    h.check_discards();
  endtask

  // reinitialization of this input, then the whole store is usable again
  task automatic t_reinit();
    h.grant_enable = 0;
    for (int n = 0; n < 120; n++) h.send(random_tlp($urandom % NUM_PORTS, 64));
    repeat (20) @(posedge clk);
    h.grant_enable  = 1;
    h.grant_percent = 30;
    repeat (200) @(posedge clk);
    h.flush(PORT);
    h.check_discards();
    h.grant_percent = 100;
    h.grant_enable  = 0;
    for (int j = 0; j < NUM_PORTS; j++) h.mps[j] = MPS_512;
    for (int n = 0; n < 55; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_mwr(s, addr_of(s), 128);
      t.dest = n % NUM_PORTS;
      h.send(t);
    end
    h.grant_enable = 1;
    h.wait_drained();
    for (int n = 0; n < 100; n++) h.send(random_tlp($urandom % NUM_PORTS), 1);
    h.wait_drained();
    h.check_returns();
  endtask

  // small, split, packed and non-posted tlps toward random outputs
  task automatic send_mix(int count);
    for (int n = 0; n < count; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      case ($urandom % 4)
        0: t = make_mwr(s, addr_of(s) + 4 * ($urandom % 64), 1 + $urandom % 128);
        1: t = make_cpl(s, 1 + $urandom % 3, 7'($urandom), 12);
        2: t = make_mrd(s, addr_of(s), 1 + $urandom % 8);
        default: t = make_mwr(s, addr_of(s), 1 + $urandom % 3);
      endcase
      t.dest = $urandom % NUM_PORTS;
      h.send(t);
    end
  endtask

  // Flushes of other ports and reinitializations of this input, some with a
  // grant in the flush cycle, while small, split and packed tlps and two-cell
  // grants are in flight. The checker sees every cell handed out and returned.
  task automatic t_flush_stress();
    h.pair_percent = 60;
    for (int round = 0; round < 16; round++) begin
      int p;
      h.grant_enable = 0;
      for (int j = 0; j < NUM_PORTS; j++) h.mps[j] = wk_mps_e'($urandom % 3);
      send_mix(60);
      h.grant_enable  = 1;
      h.grant_percent = 30 + $urandom % 71;
      repeat ($urandom % 120) @(posedge clk);
      // containment flushes root ports only
      p = (round % 3 == 2) ? PORT : $urandom % NUM_ROOT_PORTS;
      h.flush_at_grant = h.pending_total() > 20 && ($urandom % 2 == 0);
      h.flush(p);
      h.flush_at_grant = 0;
      h.grant_enable   = 1;
      h.grant_percent  = 100;
      h.wait_drained();
    end
    h.check_discards();
  endtask

  // Reinitializations of this input raised while a cell is in its second
  // beat, or while a two-cell grant is read from the banks, between flushes
  // of other ports. Every cell keeps its four beats and no cell granted
  // before the reinitialization returns to the free list after it.
  task automatic t_flush_mid_cell();
    h.pair_percent   = 50;
    h.flush_mid_cell = 1;
    for (int round = 0; round < 16; round++) begin
      int p;
      h.flush_after_pair = round % 4 == 2;
      h.grant_enable = 0;
      for (int j = 0; j < NUM_PORTS; j++) h.mps[j] = wk_mps_e'($urandom % 3);
      send_mix(40);
      h.grant_enable  = 1;
      h.grant_percent = 100;
      repeat (20 + $urandom % 60) @(posedge clk);
      p = (round % 2 == 0) ? PORT : $urandom % NUM_ROOT_PORTS;
      h.flush(p);
      h.wait_drained();
    end
    h.flush_mid_cell   = 0;
    h.flush_after_pair = 0;
    h.check_discards();
  endtask

  // rejected tlps give their cells back
  task automatic t_reject();
    for (int round = 0; round < 6; round++) begin
      h.grant_enable = 0;
      for (int n = 0; n < 60; n++) begin
        voq_tlp t;
        int s = h.next_serial();
        t = (n % 2 == 0) ? make_mwr(s, addr_of(s), 1 + $urandom % 128) :
            make_cpl(s, 1 + $urandom % 8, 7'h0, 32);
        t.dest = $urandom % NUM_PORTS;
        t.good = ($urandom % 3) != 0;
        h.send(t);
      end
      h.grant_enable = 1;
      h.wait_drained();
    end
    // with no cell lost, 495 cells of long writes still fit
    h.grant_enable = 0;
    for (int j = 0; j < NUM_PORTS; j++) h.mps[j] = MPS_512;
    for (int n = 0; n < 55; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_mwr(s, addr_of(s), 128);
      t.dest = n % NUM_PORTS;
      h.send(t);
    end
    h.grant_enable = 1;
    h.wait_drained();
    h.check_returns();
    h.check_discards();
  endtask

  // UR completions that the ingress sends back to its own port, one kind of
  // rejected request each: I/O read and write, configuration read and write,
  // locked read, the three AtomicOps, and a memory read (Bus Master Enable
  // clear, inside the port's own windows or poisoned toward the host).
  localparam int UR_KINDS = 9;
  localparam int ADVERTISED_HEADERS = 64;

  function automatic voq_tlp ingress_ur(int kind, bit ido);
    voq_tlp r;
    voq_tlp u;
    int s = h.next_serial();
    case (kind)
      0: begin
        r = make_iowr(s);
        r.bytes[0] = {FMT_3DW_NODATA, TYPE_IO};
        while (r.bytes.size() > 12) void'(r.bytes.pop_back());
      end
      1: r = make_iowr(s);
      2: r = make_cfg(s, 0, 8'h05);
      3: r = make_cfg(s, 1, 8'h05);
      4: begin
        r = make_mrd(s, addr_of(s) + 8, 3, 4'b1110, 4'b0011);
        r.bytes[0][4:0] = TYPE_MEM_LOCKED;
      end
      5: begin
        r = make_mwr(s, addr_of(s), 1);
        r.bytes[0][4:0] = TYPE_FETCH_ADD;
      end
      6: begin
        r = make_mwr(s, addr_of(s), 2);
        r.bytes[0][4:0] = TYPE_SWAP;
      end
      7: begin
        r = make_mwr(s, addr_of(s), 4);
        r.bytes[0][4:0] = TYPE_CAS;
      end
      default:
      r = make_mrd(s, addr_of(s) + 4 * ($urandom % 32), 1 + $urandom % 16, 4'($urandom),
                   4'($urandom));
    endcase
    r.bytes[1][2] = ido;

    u = new();
    u.serial = s;
    u.kind = KIND_CPL;
    u.cls = CLS_CPL;
    u.dest = PORT;
    ur_bytes(r, PORT, 1'b1, u);
    u.ido = ido;
    u.relaxed = kind == 1 || kind == 3;
    u.order_id = 16'((PORT + 1) << 3);
    return u;
  endfunction

  int mark_hdr [NUM_CLASSES];
  int mark_data[NUM_CLASSES];

  task automatic mark_returns();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      mark_hdr[c]  = h.returned_hdr[c];
      mark_data[c] = h.returned_data[c];
    end
  endtask

  // exactly the non-posted headers given, and nothing else, since the mark
  task automatic check_np_returns(int headers, string what);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      int hdr;
      int data;
      hdr  = h.returned_hdr[c] - mark_hdr[c];
      data = h.returned_data[c] - mark_data[c];
      if (hdr != ((c == int'(CLS_NP)) ? headers : 0) || data != 0) begin
        h.fail($sformatf("%s: class %0d got %0d/%0d back", what, c, hdr, data));
      end
    end
  endtask

  // each kind leaves toward its port and gives back one non-posted header
  task automatic t_ur_return();
    for (int kind = 0; kind < UR_KINDS; kind++) begin
      for (int ido = 0; ido < 2; ido++) begin
        mark_returns();
        h.send(ingress_ur(kind, 1'(ido)));
        h.wait_drained();
        check_np_returns(1, $sformatf("ur completion of kind %0d, ido %0d", kind, ido));
      end
    end

    // several held together
    h.grant_mask[PORT] = 0;
    mark_returns();
    for (int n = 0; n < 4 * UR_KINDS; n++) h.send(ingress_ur(n % UR_KINDS, 1'(n / UR_KINDS % 2)));
    repeat (40) @(posedge clk);
    check_np_returns(0, "ur completions still queued");
    h.grant_mask[PORT] = 1;
    h.wait_drained();
    check_np_returns(4 * UR_KINDS, "packed ur completions");
    h.check_returns();
    h.check_discards();
  endtask

  // Each kind that reaches the store while its port is blocked is discarded
  // and gives back one non-posted header. Those queued when the input
  // reinitializes give nothing back, because the ingress resets its ledger.
  task automatic t_ur_return_discard();
    h.flush(PORT, 0);
    for (int kind = 0; kind < UR_KINDS; kind++) begin
      mark_returns();
      h.send(ingress_ur(kind, 1'(kind % 2)));
      repeat (40) @(posedge clk);
      check_np_returns(1, $sformatf("discarded ur completion of kind %0d", kind));
    end
    h.check_returns();
    h.check_discards();
    @(negedge clk);
    h.blocked[PORT] = 0;
    repeat (8) @(posedge clk);

    h.grant_mask[PORT] = 0;
    for (int n = 0; n < 2 * UR_KINDS; n++) h.send(ingress_ur(n % UR_KINDS, 1'(n % 2)));
    repeat (20) @(posedge clk);
    h.flush(PORT);
    h.grant_mask[PORT] = 1;
    mark_returns();
    repeat (200) @(posedge clk);
    check_np_returns(0, "after the reinitialization");
    h.check_discards();
  endtask

  // Three advertisements' worth of ur completions, each sent only with a
  // non-posted header free as the link partner would. The first
  // advertisement is held in the store at once. The class must keep going,
  // completion headers must never come back, and a full advertisement of
  // memory reads must still pass afterwards.
  task automatic t_ur_return_many();
    int sent;
    mark_returns();
    sent = 0;
    h.grant_mask[PORT] = 0;
    for (int n = 0; n < 3 * ADVERTISED_HEADERS; n++) begin
      int start;
      start = h.cycle;
      while (sent - (h.returned_hdr[CLS_NP] - mark_hdr[CLS_NP]) >= ADVERTISED_HEADERS &&
             h.cycle - start < 4000) begin
        @(posedge clk);
      end
      if (sent - (h.returned_hdr[CLS_NP] - mark_hdr[CLS_NP]) >= ADVERTISED_HEADERS) begin
        h.fail($sformatf("no non-posted header back after %0d ur completions", sent));
        break;
      end
      if (h.returned_hdr[CLS_CPL] != mark_hdr[CLS_CPL]) begin
        h.fail($sformatf(
               "%0d completion headers back beyond the %0d advertised",
               h.returned_hdr[CLS_CPL] - mark_hdr[CLS_CPL],
               ADVERTISED_HEADERS
               ));
        break;
      end
      h.send(ingress_ur(n % UR_KINDS, 1'(n % 2)), $urandom % 3);
      sent++;
      if (sent == ADVERTISED_HEADERS) begin
        repeat (40) @(posedge clk);
        check_np_returns(0, "a full advertisement of ur completions held");
        h.grant_mask[PORT] = 1;
        h.grant_percent = 40;
      end
    end
    h.grant_mask[PORT] = 1;
    h.grant_percent = 100;
    h.wait_drained();
    check_np_returns(sent, "every ur completion gone");

    h.grant_mask[5] = 0;
    for (int n = 0; n < ADVERTISED_HEADERS; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_mrd(s, addr_of(s), 1 + $urandom % 32);
      t.dest = 5;
      h.send(t);
    end
    h.grant_mask[5] = 1;
    h.wait_drained();
    check_np_returns(sent + ADVERTISED_HEADERS, "memory reads after the ur completions");
    h.check_returns();
    h.check_discards();
  endtask

  // a double-bit error in bank 0 flags the beats read from it
  task automatic t_dbe();
    int sent = 0;
    int made = h.pieces_made;
    h.grant_enable = 0;
    for (int n = 0; n < 12; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_mwr(s, addr_of(s), 4 + 10 * n);
      t.dest = 1 + n % 3;
      h.send(t);
      sent++;
    end
    repeat (10) @(posedge clk);
    h.corrupt_bank0();
    h.expect_uerr  = 1;
    h.grant_enable = 1;
    h.wait_drained();
    sent = h.pieces_made - made;
    if (h.uerr_tlps != sent) h.fail($sformatf("%0d of %0d tlps flagged", h.uerr_tlps, sent));
    if (h.dbe_events == 0) h.fail("no uncorrectable error reported");
    h.expect_uerr = 0;
    // cells written again read clean
    for (int n = 0; n < 40; n++) h.send(random_tlp($urandom % NUM_PORTS, 16));
    h.wait_drained();
    h.check_returns();
  endtask

  // Every word of one bank of both inputs read with an uncorrectable lane.
  // Each beat on the crossbar carries uerr exactly when its bank word had
  // the error, on both lanes, and each read reports the error. Two check
  // bits are flipped, so the data still names its tlp.
  task automatic t_dbe_beats(int bank);
    h.grant_enable  = 0;
    hh.grant_enable = 0;
    for (int n = 0; n < 40; n++) begin
      h.send(random_tlp($urandom % NUM_PORTS, 40));
      hh.send(host_tlp(n));
    end
    repeat (10) @(posedge clk);
    for (int w = 0; w < VOQ_CELLS; w++) begin
      for (int b = 0; b < 2; b++) begin
        if (bank == 0) begin
          h.dut.g_bank[0].u_bank.u_ram.u_upset.flip(w, BANK_CHECK_BIT + b);
          hh.dut.g_bank[0].u_bank.u_ram.u_upset.flip(w, BANK_CHECK_BIT + b);
        end else begin
          h.dut.g_bank[1].u_bank.u_ram.u_upset.flip(w, BANK_CHECK_BIT + b);
          hh.dut.g_bank[1].u_bank.u_ram.u_upset.flip(w, BANK_CHECK_BIT + b);
        end
      end
    end
    h.expect_uerr = 1;
    hh.expect_uerr = 1;
    h.bank_uerr_check = 1;
    hh.bank_uerr_check = 1;
    h.bank_uerr[bank] = 1;
    hh.bank_uerr[bank] = 1;
    h.grant_enable = 1;
    hh.grant_enable = 1;
    h.wait_drained();
    hh.wait_drained();
    if (h.uerr_tlps == 0 || hh.uerr_tlps == 0) h.fail("no tlp flagged");
    if (h.dbe_events == 0 || hh.dbe_events == 0) h.fail("no uncorrectable error reported");
    h.bank_uerr_check = 0;
    hh.bank_uerr_check = 0;
    h.expect_uerr = 0;
    hh.expect_uerr = 0;
    h.check_returns();
    hh.check_returns();
  endtask

  // pieces follow the mps in force when a tlp is written, and a later change leaves them
  task automatic t_mps_change();
    h.grant_enable = 0;
    h.mps[6] = MPS_128;
    for (int n = 0; n < 16; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = (n % 2 == 0) ? make_mwr(s, addr_of(s) + 4 * ($urandom % 200), 32 + $urandom % 96) :
          make_cpl(s, 32 + $urandom % 96, 7'(8'h40 | 8'($urandom)), 512);
      t.dest = 6;
      h.send(t);
    end
    h.grant_enable  = 1;
    h.grant_percent = 40;
    repeat (60) @(posedge clk);
    h.mps[6] = MPS_512;
    repeat (60) @(posedge clk);
    h.mps[6] = MPS_256;
    h.wait_drained();
    h.grant_percent = 100;
    h.check_returns();
  endtask

  // host input: back-pressure and the two-cycle admission rule
  task automatic t_host();
    for (int n = 0; n < 200; n++) begin
      voq_tlp t;
      int s = hh.next_serial();
      case ($urandom % 4)
        0: t = make_mwr(s, addr_of(s), 1 + $urandom % 128);
        1: t = make_mrd(s, addr_of(s), 1 + $urandom % 32);
        2: t = make_cpl(s, 1 + $urandom % 64, 7'($urandom), 256);
        default: t = make_mwr(s, addr_of(s), 1);
      endcase
      t.dest = $urandom % NUM_ROOT_PORTS;
      hh.send(t);
    end
    hh.wait_drained();
    hh.grant_mask[2] = 0;
    for (int n = 0; n < 30; n++) begin
      voq_tlp t;
      int s = hh.next_serial();
      t = (n % 2 == 0) ? make_mrd(s, addr_of(s), 8) : make_mwr(s, addr_of(s), 8);
      t.dest = 2;
      hh.send(t);
    end
    repeat (40) @(posedge clk);
    hh.flush(2);
    hh.grant_mask[2] = 1;
    hh.wait_drained();
    hh.check_returns();
    hh.check_discards();
  endtask

  // host requests whose tags end while they wait cross with the kill flag, other tlps never do
  task automatic t_depart_kill();
    hh.grant_enable = 0;
    for (int n = 0; n < 240; n++) begin
      voq_tlp t;
      int s = hh.next_serial();
      case ($urandom % 5)
        0: t = make_mwr(s, addr_of(s), 1 + $urandom % 16);
        1: t = make_cpl(s, 1 + $urandom % 8, 7'($urandom), 32);
        2: t = make_cfg(s, 1'($urandom % 2), 8'(1 + $urandom % 8));
        default: t = make_mrd(s, addr_of(s), 1 + $urandom % 32);
      endcase
      t.dest = $urandom % NUM_ROOT_PORTS;

      // the first requests wait in the store while their tags end, the rest cross as they come
      if (n == 40) hh.grant_enable = 1;
      hh.send(t);
      if (n % 16 == 15) begin
        for (int k = 0; k < 32; k++) hh.ended_tags[$urandom%256] = 1'b1;
      end
    end
    for (int wait_cycle = 0; wait_cycle < 3000 && hh.pending_total() != 0; wait_cycle++) begin
      @(posedge clk);
      if ($urandom % 4 == 0) hh.ended_tags[$urandom%256] = 1'b1;
    end
    hh.wait_drained();
    if (hh.kills == 0 || hh.kills == hh.departures) begin
      hh.fail($sformatf("%0d of %0d host requests killed", hh.kills, hh.departures));
    end
    hh.check_returns();
  endtask

  // Two flipped bits in one lane of every word of a queue memory of input 8,
  // so its next read of any word that was not written again is uncorrectable.
  task automatic corrupt_host(int memory);
    for (int w = 0; w < VOQ_CELLS; w++) begin
      for (int b = 0; b < 2; b++) begin
        case (memory)
          HOST_LINK: hh.dut.u_head.u_link.u_ram.u_upset.flip(w, b);
          HOST_DESC: hh.dut.u_head.u_desc.u_ram.u_upset.flip(w, b);
          default:   if (w < VOQ_CELLS / 4) hh.dut.u_free.u_ram.u_ram.u_upset.flip(w, b);
        endcase
      end
    end
  endtask

  function automatic voq_tlp host_tlp(int n);
    voq_tlp t;
    int s = hh.next_serial();
    case (n % 5)
      0: t = make_mrd(s, addr_of(s), 1 + $urandom % 32);
      1: t = make_cfg(s, 1'($urandom % 2), 8'(1 + $urandom % 8));
      2: t = make_mwr(s, addr_of(s), 16 + $urandom % 100);
      3: t = make_cpl(s, 16 + $urandom % 48, 7'($urandom), 256);
      default: t = make_mwr(s, addr_of(s), 1 + $urandom % 4);
    endcase
    t.dest = (n % 7 == 0) ? 2 : $urandom % NUM_ROOT_PORTS;
    return t;
  endfunction

  // An uncorrectable error in the link, descriptor or free-list memory of
  // input 8 reinitializes it once the tlps that had started have crossed.
  // Every request still queued is left to the tracker, every other tlp is
  // counted, all credits come back and the whole store is free again.
  task automatic t_host_reinit(int memory);
    int start;
    hh.expect_uerr = 1;
    if (memory == HOST_FREE) begin
      // spill free cells into the memory first
      for (int n = 0; n < 150; n++) hh.send(host_tlp(n));
      hh.wait_drained();
      corrupt_host(memory);
    end
    hh.grant_enable = 0;
    for (int n = 0; n < 80; n++) hh.send(host_tlp(n));
    if (memory != HOST_FREE) corrupt_host(memory);
    hh.grant_enable = 1;
    hh.grant_percent = 50;
    start = hh.cycle;
    while (hh.purges == 0 && hh.cycle - start < 20000) @(posedge clk);
    if (hh.purges == 0) hh.fail("input 8 never reinitialized");
    hh.grant_percent = 100;
    for (int n = 0; n < 40; n++) hh.send(host_tlp(n), 1);
    hh.wait_drained();
    $display("%0d requests left to the tracker, %0d tlps counted, %0d errors reported",
             hh.ended_serials.size(), hh.host_lost, hh.dbe_events);
    if (hh.purges != 1) hh.fail($sformatf("%0d reinitializations", hh.purges));
    if (hh.dbe_events == 0) hh.fail("no uncorrectable error reported");
    if (hh.ended_serials.size() == 0) hh.fail("no request was queued at the reinitialization");
    if (hh.host_lost_expected == 0) hh.fail("no tlp was lost at the reinitialization");
    if (hh.host_lost != hh.host_lost_expected) begin
      hh.fail($sformatf(
              "%0d host discards counted, %0d expected", hh.host_lost, hh.host_lost_expected));
    end
    if (hh.dut.free_cells != (VOQ_CELL_W + 1)'(VOQ_CELLS)) begin
      hh.fail($sformatf("%0d cells free when idle", hh.dut.free_cells));
    end

    // with no cell lost, 495 cells of long writes fit again
    hh.grant_enable = 0;
    for (int j = 0; j < NUM_PORTS; j++) hh.mps[j] = MPS_512;
    for (int n = 0; n < 55; n++) begin
      voq_tlp t;
      int s = hh.next_serial();
      t = make_mwr(s, addr_of(s), 128);
      t.dest = n % NUM_ROOT_PORTS;
      hh.send(t);
    end
    hh.grant_enable = 1;
    hh.wait_drained();
    if (hh.purges != 1) hh.fail("input 8 reinitialized again");
    hh.check_returns();
    hh.check_discards();
  endtask

  // two flipped bits in one lane of one word of a queue memory of input 8
  task automatic flip_host(int memory, int word);
    for (int b = 0; b < 2; b++) begin
      case (memory)
        HOST_LINK: hh.dut.u_head.u_link.u_ram.u_upset.flip(word, b);
        HOST_DESC: hh.dut.u_head.u_desc.u_ram.u_upset.flip(word, b);
        default:   hh.dut.u_free.u_ram.u_ram.u_upset.flip(word, b);
      endcase
    end
  endtask

  // An uncorrectable word that only the scrubber reads reinitializes input 8
  // as one found by a functional read does. The word lies beyond every cell
  // and free-list word in use, and it is repaired once input 8 has
  // reinitialized, as a later write to it would.
  task automatic t_host_reinit_scrub(int memory);
    int word;
    int start;
    int port;
    port = (memory == HOST_FREE) ? 2 : (memory == HOST_LINK) ? 3 : 4;
    hh.grant_enable = 0;
    for (int n = 0; n < 80; n++) hh.send(host_tlp(n));

    // a cell that has never been used since reset, so no functional read reaches its words
    word = (memory == HOST_FREE) ? wk_voq_pkg::FREE_WORDS - 1 : int'(hh.dut.u_free.fresh_q) + 8;
    if (word >= VOQ_CELLS) hh.fail("no unused cell to corrupt");
    flip_host(memory, word);
    hh.grant_enable = 1;
    hh.grant_percent = 10;
    hh.scrub_on = 1;
    start = hh.cycle;
    while (hh.purges == 0 && hh.cycle - start < 20000) @(posedge clk);
    if (hh.purges == 0) hh.fail("input 8 never reinitialized");
    if (hh.scrub_uncorrectable[port] == 0) hh.fail("the scrubber found no uncorrectable word");
    flip_host(memory, word);
    hh.scrub_on = 0;
    hh.grant_percent = 100;
    for (int n = 0; n < 40; n++) hh.send(host_tlp(n), 1);
    hh.wait_drained();
    $display("%0d requests left to the tracker, %0d tlps counted, %0d uncorrectable scrub reads",
             hh.ended_serials.size(), hh.host_lost, hh.scrub_uncorrectable[port]);
    if (hh.purges != 1) hh.fail($sformatf("%0d reinitializations", hh.purges));
    if (hh.ended_serials.size() == 0) hh.fail("no request was queued at the reinitialization");
    if (hh.host_lost_expected == 0) hh.fail("no tlp was lost at the reinitialization");
    if (hh.host_lost != hh.host_lost_expected) begin
      hh.fail($sformatf(
              "%0d host discards counted, %0d expected", hh.host_lost, hh.host_lost_expected));
    end
    if (hh.dut.free_cells != (VOQ_CELL_W + 1)'(VOQ_CELLS)) begin
      hh.fail($sformatf("%0d cells free when idle", hh.dut.free_cells));
    end
    hh.check_returns();
    hh.check_discards();
  endtask

  // a voq with a deep queue of one-cell units sends a cell every timeslot
  task automatic t_throughput();
    int first;
    int cells;
    h.grant_enable = 0;
    for (int n = 0; n < 64; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      // 12 header bytes and 52 payload bytes fill one cell
      t = make_mwr(s, addr_of(s), 13);
      t.dest = (n < 48) ? 2 : 6;
      h.send(t);
    end
    cells = h.cells_seen;
    h.grant_enable = 1;
    first = h.cycle;
    while (h.cells_seen - cells < 64 && h.cycle - first < 2000) @(posedge clk);
    $display("64 one-cell units left in %0d cycles", h.cycle - first);
    if (h.cycle - first > 4 * 64 + 16)
      h.fail($sformatf("64 cells took %0d cycles", h.cycle - first));
    h.wait_drained();
    h.check_returns();
  endtask

  // the scrubber gets a slot in every memory under full traffic
  task automatic t_scrub();
    h.scrub_on  = 1;
    hh.scrub_on = 1;
    fork
      for (int n = 0; n < 400; n++) h.send(random_tlp($urandom % NUM_PORTS, 64));
      for (int n = 0; n < 400; n++) begin
        voq_tlp t;
        int s = hh.next_serial();
        t = (n % 3 == 0) ? make_mwr(s, addr_of(s), 1) : make_mwr(s, addr_of(s), 1 + $urandom % 64);
        t.dest = $urandom % NUM_ROOT_PORTS;
        hh.send(t);
      end
    join
    h.wait_drained();
    hh.wait_drained();
    for (int k = 0; k < 5; k++) begin
      $display("memory %0d scrubbed %0d / %0d words", k, h.scrub_acks[k], hh.scrub_acks[k]);
      if (h.scrub_acks[k] < 64 || hh.scrub_acks[k] < 64)
        h.fail($sformatf("memory %0d starved of scrub slots", k));
    end
    h.check_returns();
    hh.check_returns();
  endtask

  // reset in mid-traffic, then a tlp in the first cycle after it
  task automatic t_reset_mid();
    fork
      for (int n = 0; n < 60; n++) h.send(random_tlp($urandom % NUM_PORTS, 64));
      for (int n = 0; n < 60; n++) begin
        voq_tlp t;
        int s = hh.next_serial();
        t = make_mwr(s, addr_of(s), 1 + $urandom % 64);
        t.dest = $urandom % NUM_ROOT_PORTS;
        hh.send(t);
      end
    join_any
    disable fork;
    @(negedge clk);
    rst_n = 0;
    h.quiet = 1;
    hh.quiet = 1;
    repeat (3) @(posedge clk);
    h.model_reset();
    hh.model_reset();
    @(negedge clk);
    rst_n = 1;
    h.quiet = 0;
    hh.quiet = 0;
    begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_mwr(s, addr_of(s), 2);
      t.dest = 1;
      h.send(t);
      s = hh.next_serial();
      t = make_mrd(s, addr_of(s), 2);
      t.dest = 5;
      hh.send(t);
    end
    for (int n = 0; n < 100; n++) h.send(random_tlp($urandom % NUM_PORTS, 64));
    h.wait_drained();
    hh.wait_drained();
    h.check_returns();
    hh.check_returns();
  endtask

  // everything at once on fixed seeds
  task automatic t_random();
    for (int j = 0; j < NUM_ROOT_PORTS; j++) h.rcb128[j] = $urandom % 2;
    for (int n = 0; n < 1500; n++) begin
      voq_tlp t;
      t = random_tlp($urandom % NUM_PORTS);
      t.good = ($urandom % 20) != 0;
      if (t.cls == CLS_CPL) t.ro = ($urandom % 4) == 0;
      if (t.cls != CLS_P) t.ido = ($urandom % 4) == 0;
      h.send(t, $urandom % 2);
      if (n % 100 == 50) begin
        int j = $urandom % NUM_PORTS;
        h.mps[j] = wk_mps_e'($urandom % 3);
        h.grant_percent = 20 + $urandom % 81;
      end
      if (n % 300 == 150) begin
        h.set_credits($urandom % NUM_PORTS, wk_class_e'($urandom % 3), 0, 0);
      end
      if (n % 300 == 280) begin
        for (int j = 0; j < NUM_PORTS; j++) h.give_credits(j, CLS_P, 64, 1024);
        for (int j = 0; j < NUM_PORTS; j++) h.give_credits(j, CLS_NP, 64, 1024);
        for (int j = 0; j < NUM_PORTS; j++) h.give_credits(j, CLS_CPL, 64, 1024);
      end
    end
    h.grant_percent = 100;
    for (int j = 0; j < NUM_PORTS; j++) begin
      h.give_credits(j, CLS_P, 64, 1024);
      h.give_credits(j, CLS_NP, 64, 1024);
      h.give_credits(j, CLS_CPL, 64, 1024);
    end
    h.wait_drained(100000);
    h.check_returns();
    h.check_discards();
  endtask

  // two cells of one tlp per grant wherever the store offers them
  task automatic two_cell_on();
    h.pair_percent  = 100;
    hh.pair_percent = 100;
  endtask

  task automatic two_cell_done();
    $display("two-cell grants %0d", h.pairs_granted + hh.pairs_granted);
    if (h.pairs_granted + hh.pairs_granted == 0) h.fail("no two-cell grant was made");
  endtask

  // 32 two-cell writes leave in 32 timeslots, a whole tlp per grant
  task automatic t_two_cell_throughput();
    int first;
    int cells;
    two_cell_on();
    h.grant_enable = 0;
    for (int n = 0; n < 32; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      // 12 header bytes and 80 payload bytes take two cells
      t = make_mwr(s, addr_of(s), 20);
      t.dest = (n < 24) ? 2 : 6;
      h.send(t);
    end
    cells = h.cells_seen;
    h.grant_enable = 1;
    first = h.cycle;
    while (h.cells_seen - cells < 64 && h.cycle - first < 2000) @(posedge clk);
    $display("32 two-cell tlps left in %0d cycles", h.cycle - first);
    if (h.cycle - first > 4 * 32 + 16)
      h.fail($sformatf("64 cells took %0d cycles", h.cycle - first));
    h.wait_drained();
    h.check_returns();
    two_cell_done();
  endtask

  function automatic voq_tlp short_write(int j, int dw);
    voq_tlp t;
    int s = h.next_serial();
    t = make_mwr(s, addr_of(s), dw);
    t.dest = j;
    return t;
  endfunction

  task automatic next_pairs_done(int least);
    $display("two-cell grants %0d, %0d of them into the unit behind", h.pairs_granted,
             h.next_pairs_granted);
    if (h.next_pairs_granted < least) begin
      h.fail($sformatf(
             "%0d grants took the unit behind the head, expected %0d or more",
             h.next_pairs_granted,
             least
             ));
    end
  endtask

  // Alternating 20-byte and 36-byte writes take a cell each and arrive about
  // every 3.5 cycles. One cell per grant falls behind the stream, two cells
  // per grant keep up with it. The lag is counted from the last tlp sent to
  // its cell on the crossbar.
  task automatic stream_short_writes(int pairs_percent, output int lag);
    int cells;
    h.pair_percent = pairs_percent;
    h.set_feed(FEED_BEAT);
    cells = h.cells_seen;
    for (int n = 0; n < 64; n++) h.send(short_write(2, (n % 2 == 0) ? 2 : 6));
    h.feed = FEED_READY;
    lag = h.cycle;
    while (h.cells_seen - cells < 64 && h.cycle - lag < 2000) @(posedge clk);
    lag = h.cycle - lag;
    h.wait_drained();
  endtask

  task automatic t_two_cell_next_throughput();
    int single_lag;
    int pair_lag;
    stream_short_writes(0, single_lag);
    stream_short_writes(100, pair_lag);
    $display("last cell left %0d cycles after the last tlp with one cell per grant, %0d with two",
             single_lag, pair_lag);
    if (pair_lag > 24) h.fail($sformatf("two-cell grants fell %0d cycles behind", pair_lag));
    if (pair_lag >= single_lag) h.fail("two-cell grants did not shorten the queue");
    h.check_returns();
    next_pairs_done(4);
  endtask

  // The unit behind fits only with the credits of the head, so it waits.
  task automatic t_two_cell_next_credits();
    voq_tlp first;
    voq_tlp second;
    two_cell_on();
    h.auto_return = 0;
    h.set_credits(5, CLS_P, 1, 64);
    h.grant_enable = 0;
    first = short_write(5, 2);
    second = short_write(5, 6);
    h.send(first);
    h.send(second);
    repeat (8) @(posedge clk);
    h.grant_enable = 1;
    repeat (60) @(posedge clk);
    if (still_queued(5, first)) h.fail("first write did not leave on its credits");
    if (!still_queued(5, second)) h.fail("second write left without credits");
    if (h.next_pairs_granted != 0) h.fail("unit behind granted beyond the credits");
    h.give_credits(5, CLS_P, 1, 64);
    h.wait_drained();

    // with room for both, one grant takes both
    h.grant_enable = 0;
    h.set_credits(5, CLS_P, 2, 4);
    h.send(short_write(5, 2));
    h.send(short_write(5, 6));
    repeat (8) @(posedge clk);
    h.grant_enable = 1;
    h.wait_drained();
    h.auto_return = 1;
    h.check_returns();
    next_pairs_done(1);
  endtask

  // A strict completion behind a relaxed one is not offered while a posted
  // write that came before both is stuck.
  task automatic t_two_cell_next_order();
    voq_tlp p;
    voq_tlp relaxed;
    voq_tlp strict;
    int s;
    two_cell_on();
    hold_posted(4, p);
    h.grant_enable = 0;
    s = h.next_serial();
    relaxed = make_cpl(s, 2, 7'h10, 8, 1);
    relaxed.ro = 1;
    relaxed.dest = 4;
    s = h.next_serial();
    strict = make_cpl(s, 2, 7'h14, 8);
    strict.dest = 4;
    h.send(relaxed);
    h.send(strict);
    repeat (8) @(posedge clk);
    h.grant_enable = 1;
    repeat (200) @(posedge clk);
    if (still_queued(4, relaxed)) h.fail("relaxed completion did not pass the posted write");
    if (!still_queued(4, strict)) h.fail("strict completion passed the posted write");
    release_posted(4);
    h.check_returns();
    if (h.next_pairs_granted != 0) h.fail("strict completion offered behind a relaxed one");
  endtask

  // A read behind a read is not offered when a posted write entered the voq
  // between them and has not left.
  task automatic t_two_cell_next_posted();
    voq_tlp p;
    voq_tlp earlier;
    voq_tlp later;
    int s;
    two_cell_on();
    h.set_credits(6, CLS_P, 0, 0);
    h.grant_enable = 0;
    s = h.next_serial();
    earlier = make_mrd(s, addr_of(s), 4);
    earlier.dest = 6;
    h.send(earlier);
    p = short_write(6, 4);
    h.send(p);
    s = h.next_serial();
    later = make_mrd(s, addr_of(s), 4);
    later.dest = 6;
    h.send(later);
    repeat (8) @(posedge clk);
    h.grant_enable = 1;
    repeat (200) @(posedge clk);
    if (still_queued(6, earlier)) h.fail("first read did not leave");
    if (!still_queued(6, later)) h.fail("second read passed the posted write");
    release_posted(6);
    h.check_returns();
    if (h.next_pairs_granted != 0) h.fail("read offered behind a posted write");

    // Without the write between them, both leave in one grant. The first one
    // uses IDO, which keeps the two reads out of one cell.
    h.grant_enable = 0;
    for (int n = 0; n < 2; n++) begin
      s = h.next_serial();
      later = make_mrd(s, addr_of(s), 4, 4'hF, 4'hF, n == 0);
      later.ido = n == 0;
      later.dest = 6;
      h.send(later);
    end
    repeat (8) @(posedge clk);
    h.grant_enable = 1;
    h.wait_drained();
    h.check_returns();
    next_pairs_done(1);
  endtask

  // Small tlps of one to four beats commit and pack while two-cell grants
  // read bank 0, so the bank write queues see their busiest patterns.
  task automatic t_two_cell_pack_random();
    two_cell_on();
    for (int n = 0; n < 3000; n++) begin
      voq_tlp t;
      int j = $urandom % 3;
      int pick = $urandom % 4;
      int s = h.next_serial();
      if (pick == 0) begin
        t = make_mrd(s, addr_of(s), 1 + $urandom % 16);
      end else if (pick == 1) begin
        t = make_cpl(s, $urandom % 5, 7'($urandom), 4 * (1 + $urandom % 8));
        t.ro = ($urandom % 4) == 0;
      end else begin
        t = make_mwr(s, addr_of(s), 1 + $urandom % 12);
      end
      t.dest = j;
      h.send(t, ($urandom % 4 == 0) ? 1 : 0);
      if (n % 200 == 100) h.grant_percent = 30 + $urandom % 71;
    end
    h.grant_percent = 100;
    h.wait_drained(100000);
    h.check_returns();
    next_pairs_done(50);
  endtask

  // A stream is queued whole, so the driver starts each tlp in the cycle after
  // the one before when its feed allows. A send waits for its tlp to leave,
  // which puts an idle cycle or two between tlps.
  task automatic send_stream(voq_tlp stream[$], int gap, bit report = 1);
    int first;
    int starts = h.tlp_starts;
    foreach (stream[n]) begin
      h.tx_q.push_back(stream[n]);
      h.tx_gap.push_back(gap);
    end
    while (h.tlp_starts == starts) @(posedge clk);
    first = h.cycle;
    while (!stream[stream.size()-1].sent) @(posedge clk);
    if (report) begin
      $display("%0d tlps started in %0d cycles, %0d beats lost", stream.size(), h.cycle - first,
               h.lost_beats);
    end
  endtask

  // One-beat tlps of 12 or 16 bytes toward the outputs in turn, each taking
  // 20 or 24 bytes of a Gen3 x4 link (1.95 or 2.34 cycles). The store must
  // take every beat, and every tlp must leave.
  task automatic stream_one_beat(int tlp_bytes, int count);
    int outputs[7] = '{0, 1, 2, 4, 5, 6, 7};
    voq_tlp stream[$];
    two_cell_on();
    h.set_feed(FEED_LINK);
    for (int n = 0; n < count; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      if (tlp_bytes == 12) begin
        t = (n % 2 == 0) ? make_mrd(s, addr_of(s), 1) : make_cpl(s, 0, 7'h00, 4);
        t.relaxed = t.cls == CLS_CPL;
      end else begin
        t = (n % 2 == 0) ? make_mwr(s, addr_of(s), 1) :
            make_mrd(s, 64'h0000_0001_0000_0000 + addr_of(s), 1);
      end
      if (t.bytes.size() != tlp_bytes) h.fail($sformatf("%0d-byte tlp made", t.bytes.size()));
      t.dest = outputs[n%7];
      stream.push_back(t);
    end
    $display("the link takes %0.1f cycles for %0d tlps of %0d bytes",
             count * (tlp_bytes + 8) / 10.256, count, tlp_bytes);
    send_stream(stream, 0);
    h.feed = FEED_READY;
    h.wait_drained(40000);
    h.check_returns();
  endtask

  // Completions without data toward one output, one every two cycles, which
  // is as fast as a 12-byte tlp crosses the receive stream. IDO alternates, so
  // none packs with the one before and each takes a cell of its own whose
  // first beat is written to bank 0, while two-cell grants hold bank 0 in
  // phases 1 and 2 of every timeslot.
  task automatic t_one_beat_fresh_cells();
    voq_tlp stream[$];
    two_cell_on();
    h.set_feed(FEED_BEAT);
    for (int n = 0; n < 1200; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = make_cpl(s, 0, 7'h00, 4, 0, n[0]);
      t.ido = n[0];
      t.relaxed = 1;
      t.dest = 2;
      stream.push_back(t);
    end
    send_stream(stream, 1);
    h.feed = FEED_READY;
    h.wait_drained(40000);
    h.check_returns();
    if (h.packed_cells != 0) h.fail($sformatf("%0d cells were packed", h.packed_cells));
    two_cell_done();
  endtask

  // Alternating 12-byte reads and 20-byte writes with the cadence that the
  // receive stream gives them at its full rate: the read, the two beats of
  // the write in the next two cycles, then one idle cycle. The cycle after
  // each read takes no beat, so the first beat of each write waits in the
  // skid queue, and the idle cycle lets it catch up.
  task automatic t_one_beat_then_two();
    int outputs[7] = '{0, 1, 2, 4, 5, 6, 7};
    int most = 0;
    voq_tlp stream[$];
    two_cell_on();
    h.set_feed(FEED_BEAT);
    for (int n = 0; n < 1200; n++) begin
      voq_tlp t;
      int s = h.next_serial();
      t = (n % 2 == 0) ? make_mrd(s, addr_of(s), 1) : make_mwr(s, addr_of(s), 2);
      t.dest = outputs[(n/2)%7];
      stream.push_back(t);
    end
    foreach (stream[n]) begin
      h.tx_q.push_back(stream[n]);
      h.tx_gap.push_back(n % 2);
    end
    while (!stream[stream.size()-1].sent) begin
      @(posedge clk);
      if (int'(h.dut.u_write.g_port_ready.skid_count) > most)
        most = h.dut.u_write.g_port_ready.skid_count;
    end
    $display("%0d beats lost, at most %0d beats in the skid queue", h.lost_beats, most);
    h.feed = FEED_READY;
    h.wait_drained(40000);
    h.check_returns();
  endtask

  initial begin
    if ($test$plusargs("trace")) begin
      $dumpfile("voq.fst");
      $dumpvars();
    end
    if (!$value$plusargs("test=%s", test)) test = "basic";
    reset_all();
    repeat (10) @(posedge clk);

    // long and split tlps back to back would outrun the skid queue at one beat per cycle
    if (test inside {"basic", "split_completion", "split_credit_burst", "reject_release", "dbe_uerr",
        "two_cell_dbe", "mps_change", "random", "two_cell_random", "flush_stress", "flush_mid_cell"})
      h.feed = FEED_PACED;

    case (test)
      "basic": t_basic();
      "pack_rules": t_packing();
      "pack_relaxation": t_pack_relax();
      "posted_pass_np": t_posted_pass();
      "ido_ro_pass": t_relax();
      "continuation_credits": t_continuation();
      "claim": t_claim();
      "claim_until_grant": t_claim_until_grant();
      "credit_stall": t_credit_stall();
      "head_split": t_head_split();
      "split_write": t_split_write();
      "split_completion": t_split_completion();
      "split_digest": t_split_digest();
      "split_credit_burst": t_split_credit_burst();
      "split_align_link": t_split_align_link();
      "split_align_beat": t_split_align_beat();
      "split_follow_link": t_split_follow_link();
      "split_follow_beat": t_split_follow_beat();
      "split_cut_replay": t_split_cut_replay();
      "split_stream_link": t_split_stream_link();
      "split_stream_sweep": t_split_stream_sweep();
      "hold_dllp_split": hold_runs(64, 0);
      "hold_short_split": hold_runs(0, 300);
      "hold_split_sweep": t_hold_split_sweep();
      "credit_return_idle": t_credit_return_idle();
      "flush_ur": t_flush();
      "ur_ido": t_ur_ido();
      "cpl_report": t_cpl_report();
      "reinit": t_reinit();
      "reinit_grant": begin
        h.flush_at_grant = 1;
        t_reinit();
      end
      "reject_release": t_reject();
      "ur_return": t_ur_return();
      "ur_return_discard": t_ur_return_discard();
      "ur_return_many": t_ur_return_many();
      "flush_stress": t_flush_stress();
      "flush_mid_cell": t_flush_mid_cell();
      "dbe_uerr": t_dbe();
      "dbe_bank0_beats": begin
        two_cell_on();
        h.pair_percent  = 60;
        hh.pair_percent = 60;
        t_dbe_beats(0);
      end
      "dbe_bank1_beats": begin
        two_cell_on();
        h.pair_percent  = 60;
        hh.pair_percent = 60;
        t_dbe_beats(1);
      end
      "mps_change": t_mps_change();
      "host_admit_rate": t_host();
      "depart_kill": t_depart_kill();
      "host_reinit_link": t_host_reinit(HOST_LINK);
      "host_reinit_desc": t_host_reinit(HOST_DESC);
      "host_reinit_free": t_host_reinit(HOST_FREE);
      "host_scrub_link": t_host_reinit_scrub(HOST_LINK);
      "host_scrub_desc": t_host_reinit_scrub(HOST_DESC);
      "host_scrub_free": t_host_reinit_scrub(HOST_FREE);
      "two_cell_host_reinit": begin
        two_cell_on();
        hh.pair_percent = 60;
        t_host_reinit(HOST_LINK);
        two_cell_done();
      end
      "random": t_random();
      "throughput": t_throughput();
      "scrub": t_scrub();
      "reset_mid": t_reset_mid();
      "two_cell_throughput": t_two_cell_throughput();
      "two_cell_continuation": begin
        two_cell_on();
        t_continuation();
        two_cell_done();
      end
      "two_cell_flush": begin
        two_cell_on();
        t_flush();
        two_cell_done();
      end
      "two_cell_random": begin
        two_cell_on();
        h.pair_percent = 60;
        t_random();
        two_cell_done();
      end
      "two_cell_dbe": begin
        two_cell_on();
        t_dbe();
        two_cell_done();
      end
      "two_cell_next_throughput": t_two_cell_next_throughput();
      "two_cell_next_credits": t_two_cell_next_credits();
      "two_cell_next_order": t_two_cell_next_order();
      "two_cell_next_posted": t_two_cell_next_posted();
      "two_cell_pack_random": t_two_cell_pack_random();
      "link_rate_12_byte": stream_one_beat(12, 2400);
      "link_rate_16_byte": stream_one_beat(16, 1200);
      "one_beat_fresh_cells": t_one_beat_fresh_cells();
      "one_beat_then_two": t_one_beat_then_two();
      default: h.fail($sformatf("unknown test %s", test));
    endcase
    $display("test %s: %0d tlps delivered, %0d cells, %0d packed cells, %0d discards", test,
             h.delivered + hh.delivered, h.cells_seen + hh.cells_seen,
             h.packed_cells + hh.packed_cells, h.discards + hh.discards);
    if (h.errors == 0 && hh.errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", h.errors + hh.errors);
    $finish;
  end

endmodule
