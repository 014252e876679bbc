module wk_ecc_ram_exercise #(
    parameter  int WORDS  = 512,
    parameter  int DATA_W = 256,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic clk,
    input  logic run,
    output logic done,
    output int   errors
);

  // longest initialization after reset that the block allows
  localparam int INIT_CYCLES = 1024;

  // words whose reported uncorrectable lanes the ram keeps
  localparam int REPORTED_WORDS = 4;

  // independent view of the stored word
  localparam int LANE_W = 64;
  localparam int LANES = (DATA_W + LANE_W - 1) / LANE_W;

  function automatic int check_bits(input int data_bits);
    int bits;
    bits = 1;
    while ((1 << (bits - 1)) < data_bits + bits) bits++;
    return bits;
  endfunction

  function automatic int lane_data_w(input int lane);
    return (lane == LANES - 1) ? DATA_W - LANE_W * (LANES - 1) : LANE_W;
  endfunction

  localparam int FULL_CODE_W = LANE_W + check_bits(LANE_W);
  localparam int CODE_W = FULL_CODE_W * (LANES - 1) + lane_data_w(
      LANES - 1
  ) + check_bits(
      lane_data_w(LANES - 1)
  );

  function automatic int lane_base(input int lane);
    return lane * FULL_CODE_W;
  endfunction

  function automatic int lane_code_w(input int lane);
    return lane_data_w(lane) + check_bits(lane_data_w(lane));
  endfunction

  function automatic int data_position(input int data_bit);
    return lane_base(data_bit / LANE_W) + data_bit % LANE_W;
  endfunction

  logic              rst_n;
  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [DATA_W-1:0] wdata;
  logic              rvalid;
  logic [DATA_W-1:0] rdata;
  logic              rd_sbe;
  logic              rd_dbe;
  logic              scrub_req;
  logic              scrub_ack;
  logic [ADDR_W-1:0] scrub_addr;
  logic              scrub_sbe;
  logic              scrub_dbe;
  logic              init_done;

  wk_ecc_ram #(
      .WORDS (WORDS),
      .DATA_W(DATA_W)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req       (req),
      .we        (we),
      .addr      (addr),
      .wdata     (wdata),
      .rvalid    (rvalid),
      .rdata     (rdata),
      .rd_sbe    (rd_sbe),
      .rd_dbe    (rd_dbe),
      .scrub_req (scrub_req),
      .scrub_ack (scrub_ack),
      .scrub_addr(scrub_addr),
      .scrub_sbe (scrub_sbe),
      .scrub_dbe (scrub_dbe),
      .init_done (init_done)
  );

  // model of the array and of the scrub slot
  typedef enum {
    MODEL_IDLE,
    MODEL_READ,
    MODEL_CHECK
  } model_state_e;

  typedef struct {
    bit              valid;
    bit              known;
    bit [DATA_W-1:0] data;
    bit              sbe;
    bit              dbe;
    bit [LANES-1:0]  dbe_lanes;
  } expect_t;

  bit           [DATA_W-1:0] mem_model      [WORDS];
  bit           [CODE_W-1:0] flips          [WORDS];
  bit                        written        [WORDS];
  expect_t                   read_pipe      [    2];
  model_state_e              scrub_state;
  int                        scrub_ptr;
  bit           [CODE_W-1:0] scrub_flips;
  bit           [ LANES-1:0] scrub_known;
  bit           [ LANES-1:0] kept           [WORDS];
  int                        kept_count;
  bit                        scrub_raced;
  bit                        ack_due;
  int                        ack_word;
  bit                        ack_sbe;
  bit                        ack_dbe;
  int                        init_left;
  int                        init_cycles;

  int                        acks;
  int                        ack_sbe_count;
  int                        ack_dbe_count;
  int                        reads_checked;
  int                        read_dbe_count;
  int                        write_backs;
  int                        scrub_order    [    $];
  string                     name;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("%m: %0s", message);
  endfunction

  function automatic bit [DATA_W-1:0] random_data();
    bit [DATA_W-1:0] value;
    for (int chunk = 0; chunk < DATA_W; chunk += 32) value = (value << 32) | DATA_W'($urandom());
    return value;
  endfunction

  // flags and data a read of the word returns
  function automatic expect_t predict(input int word);
    expect_t result;
    int count;
    result.valid = 1'b1;
    result.known = written[word];
    result.data = mem_model[word];
    result.sbe = 1'b0;
    result.dbe = 1'b0;
    result.dbe_lanes = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      count = 0;
      for (int position = 0; position < lane_code_w(lane); position++) begin
        count += int'(flips[word][lane_base(lane)+position]);
      end
      if (count == 1) result.sbe = 1'b1;
      if (count == 2) begin
        result.dbe = 1'b1;
        result.dbe_lanes[lane] = 1'b1;
        for (int bit_index = 0; bit_index < lane_data_w(lane); bit_index++) begin
          result.data[lane*LANE_W+bit_index] ^= flips[word][lane_base(lane)+bit_index];
        end
      end
    end
    return result;
  endfunction

  // A scrub that was not overtaken leaves the word with the lanes it found, if
  // the word is kept already or an entry is free. A write forgets the word.
  function automatic void keep_lanes(input int word, input bit [LANES-1:0] lanes);
    if (kept[word] != '0) begin
      kept[word] = lanes;
      if (lanes == '0) kept_count--;
    end else if (lanes != '0 && kept_count < REPORTED_WORDS) begin
      kept[word] = lanes;
      kept_count++;
    end
  endfunction

  function automatic int next_word(input int word);
    return (word == WORDS - 1) ? 0 : word + 1;
  endfunction

  // Every cycle the driver checks what the last clock edge produced, then
  // applies the command that the test left for it. Tests call step() from many
  // places, and keeping the body here stops it being copied into each of them.
  typedef struct {
    bit              req;
    bit              we;
    int              addr;
    bit [DATA_W-1:0] wdata;
    bit              scrub;
  } command_t;

  command_t command;
  bit       reset_request;
  event     cycle_done;

  task automatic step(input bit req_in, input bit we_in, input int addr_in,
                      input bit [DATA_W-1:0] wdata_in, input bit scrub_in);
    command = '{req_in, we_in, addr_in, wdata_in, scrub_in};
    @(cycle_done);
  endtask

  task automatic drive_cycle();
    expect_t snapshot;
    bit req_in;
    bit we_in;
    int addr_in;
    bit [DATA_W-1:0] wdata_in;
    bit scrub_in;
    bit write_hit;
    bit need_write;
    bit finish;

    req_in   = command.req;
    we_in    = command.we;
    addr_in  = command.addr;
    wdata_in = command.wdata;
    scrub_in = command.scrub;
    command  = '{default: 0};

    // functional read results
    if (rvalid !== read_pipe[1].valid) begin
      fail($sformatf("rvalid %0b, expected %0b", rvalid, read_pipe[1].valid));
    end else if (rvalid) begin
      reads_checked++;
      read_dbe_count += int'(rd_dbe);
      if (rd_sbe !== read_pipe[1].sbe || rd_dbe !== read_pipe[1].dbe) begin
        fail($sformatf(
             "read flags sbe %0b dbe %0b, expected %0b %0b",
             rd_sbe,
             rd_dbe,
             read_pipe[1].sbe,
             read_pipe[1].dbe
             ));
      end
      if (read_pipe[1].known && rdata !== read_pipe[1].data) fail("read data mismatch");
    end

    // scrub results
    if (scrub_ack !== ack_due) begin
      fail($sformatf("scrub_ack %0b, expected %0b", scrub_ack, ack_due));
    end else if (scrub_ack) begin
      acks++;
      scrub_order.push_back(int'(scrub_addr));
      if (int'(scrub_addr) != ack_word) begin
        fail($sformatf("scrub_addr %0d, expected %0d", scrub_addr, ack_word));
      end
      if (scrub_sbe !== ack_sbe || scrub_dbe !== ack_dbe) begin
        fail($sformatf(
             "scrub of word %0d flags sbe %0b dbe %0b, expected %0b %0b",
             ack_word,
             scrub_sbe,
             scrub_dbe,
             ack_sbe,
             ack_dbe
             ));
      end
      ack_sbe_count += int'(scrub_sbe);
      ack_dbe_count += int'(scrub_dbe);
    end else if (scrub_sbe || scrub_dbe) begin
      fail("scrub flag without ack");
    end

    if (init_done !== (init_left == 0)) begin
      fail($sformatf("init_done %0b with %0d words left to initialize", init_done, init_left));
    end

    read_pipe[1] = read_pipe[0];
    read_pipe[0] = '{default: 0};
    ack_due = 1'b0;

    // drive
    rst_n = !reset_request;
    req = req_in;
    we = we_in;
    addr = ADDR_W'(addr_in);
    wdata = wdata_in;
    scrub_req = scrub_in;

    if (!rst_n) begin
      read_pipe[1] = '{default: 0};
      scrub_state = MODEL_IDLE;
      scrub_ptr = 0;
      init_left = WORDS;
      init_cycles = 0;
      foreach (kept[word]) kept[word] = '0;
      kept_count = 0;
    end else if (init_left != 0) begin

      // initialization writes zero to one word per cycle and ignores both ports
      mem_model[WORDS-init_left] = '0;
      flips[WORDS-init_left] = '0;
      written[WORDS-init_left] = 1'b1;
      init_left--;
      init_cycles++;
    end else begin

      // the cycle as specified
      write_hit = req_in && we_in && addr_in == scrub_ptr;
      finish = 1'b0;
      case (scrub_state)
        MODEL_IDLE: begin
          if (scrub_in && !req_in) begin
            scrub_flips = flips[scrub_ptr];
            scrub_known = kept[scrub_ptr];
            scrub_state = MODEL_READ;
          end
        end
        MODEL_READ: begin
          scrub_raced = write_hit;
          scrub_state = MODEL_CHECK;
        end
        default: begin
          snapshot = '{default: 0};
          begin
            bit [CODE_W-1:0] saved;
            saved = flips[scrub_ptr];
            flips[scrub_ptr] = scrub_flips;
            snapshot = predict(scrub_ptr);
            flips[scrub_ptr] = saved;
          end
          scrub_raced |= write_hit;
          need_write = snapshot.sbe && !snapshot.dbe;
          if (need_write && !scrub_raced && !req_in) begin
            flips[scrub_ptr] = '0;
            write_backs++;
          end
          finish = !need_write || scrub_raced || !req_in;
          if (finish) begin
            ack_due  = 1'b1;
            ack_word = scrub_ptr;
            ack_sbe  = need_write;
            ack_dbe  = (snapshot.dbe_lanes & ~scrub_known) != '0;
            if (!scrub_raced) keep_lanes(scrub_ptr, snapshot.dbe_lanes);
            scrub_ptr   = next_word(scrub_ptr);
            scrub_state = MODEL_IDLE;
          end
        end
      endcase

      if (req_in && we_in) begin
        mem_model[addr_in] = wdata_in;
        flips[addr_in] = '0;
        written[addr_in] = 1'b1;
        keep_lanes(addr_in, '0);
      end else if (req_in) begin
        read_pipe[0] = predict(addr_in);
      end
    end
    ->cycle_done;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      drive_cycle();
    end
  end

  task automatic idle(input int cycles, input bit scrub_in);
    repeat (cycles) step(1'b0, 1'b0, 0, '0, scrub_in);
  endtask

  task automatic write(input int word, input bit [DATA_W-1:0] data);
    step(1'b1, 1'b1, word, data, 1'b0);
  endtask

  task automatic read(input int word);
    step(1'b1, 1'b0, word, '0, 1'b0);
  endtask

  // The last command takes effect at the coming clock edge, so the upset is
  // placed after that edge to land where the model expects it.
  task automatic inject(input int word, input int position);
    if (clk == 1'b0) begin
      @(posedge clk);
      #1;
    end
    u_dut.u_ram.u_upset.flip(word, position);
    flips[word][position] ^= 1'b1;
  endtask

  task automatic reset(input int cycles);
    reset_request = 1'b1;
    idle(cycles, 1'b0);
    reset_request = 1'b0;
    wait_init();
  endtask

  task automatic wait_init();
    while (init_left != 0) idle(1, 1'b0);
    idle(1, 1'b0);
    if (init_cycles > INIT_CYCLES) begin
      fail($sformatf("initialization took %0d cycles, more than %0d", init_cycles, INIT_CYCLES));
    end
  endtask

  task automatic fill();
    for (int word = 0; word < WORDS; word++) write(word, random_data());
  endtask

  task automatic read_all();
    for (int word = 0; word < WORDS; word++) read(word);
    idle(2, 1'b0);
  endtask

  task automatic random_traffic(input int cycles, input int scrub_percent);
    int choice;
    for (int cycle = 0; cycle < cycles; cycle++) begin
      choice = $urandom_range(99);
      if (choice < 35) begin
        step(1'b1, 1'b1, $urandom_range(WORDS - 1), random_data(), $urandom_range(99
             ) < scrub_percent);
      end else if (choice < 70) begin
        step(1'b1, 1'b0, $urandom_range(WORDS - 1), '0, $urandom_range(99) < scrub_percent);
      end else begin
        step(1'b0, 1'b0, 0, '0, $urandom_range(99) < scrub_percent);
      end
    end
  endtask

  // scrub until the pointer reaches the word, with no traffic
  task automatic scrub_to(input int word);
    while (scrub_ptr != word || scrub_state != MODEL_IDLE) idle(1, 1'b1);
  endtask

  // tests
  task automatic test_traffic();
    fill();
    random_traffic(6000, 50);
    read_all();
    if (reads_checked < 2000) fail($sformatf("only %0d reads checked", reads_checked));
    if (acks < 100) fail($sformatf("only %0d scrub acks", acks));
    if (ack_sbe_count != 0 || ack_dbe_count != 0) fail("scrub reported errors in clean data");
  endtask

  task automatic test_errors();
    int word;
    fill();

    // one error pattern per trial on a freshly written word, read twice
    // because a functional read must not repair the array
    for (int trial = 0; trial < 200; trial++) begin
      word = $urandom_range(WORDS - 1);
      write(word, random_data());
      case (trial % 5)
        0: inject(word, data_position($urandom_range(DATA_W - 1)));
        1:
        inject(word, lane_base(LANES - 1) + lane_data_w(LANES - 1) + $urandom_range(
               check_bits(lane_data_w(LANES - 1)) - 1));
        2: begin
          int lane;
          int first;
          int second;
          lane  = $urandom_range(LANES - 1);
          first = $urandom_range(lane_code_w(lane) - 1);
          do second = $urandom_range(lane_code_w(lane) - 1); while (second == first);
          inject(word, lane_base(lane) + first);
          inject(word, lane_base(lane) + second);
        end
        3: begin
          inject(word, data_position(0));
          if (LANES > 1) inject(word, data_position(DATA_W - 1));
        end
        default: begin
          inject(word, lane_base(0) + 1);
          inject(word, lane_base(0) + 2);
          if (LANES > 1) inject(word, lane_base(LANES - 1) + 3);
        end
      endcase
      read(word);
      idle($urandom_range(1), 1'b0);
      read(word);
    end
    read_all();
  endtask

  task automatic test_scrub();
    int sbe_words;
    int dbe_words;
    int expected;
    int word;
    int kind;
    fill();

    // Words get a single-bit error, a double-bit error, or a single-bit error
    // in one lane beside a double-bit error in another, which must not be
    // written back.
    sbe_words = 0;
    dbe_words = 0;
    kind = 0;
    for (word = 3; word < WORDS; word += (WORDS < 64) ? 3 : 7) begin
      if (kind % 3 == 1) begin
        inject(word, lane_base(0) + 5);
        inject(word, lane_base(0) + 9);
        dbe_words++;
      end else if (kind % 3 == 2 && LANES > 1) begin
        inject(word, lane_base(0) + $urandom_range(FULL_CODE_W - 1));
        inject(word, lane_base(LANES - 1) + 1);
        inject(word, lane_base(LANES - 1) + 2);
        dbe_words++;
      end else begin
        inject(word, $urandom_range(CODE_W - 1));
        sbe_words++;
      end
      kind++;
    end

    // two passes with reads of other words in between
    while (acks < 2 * WORDS) begin
      if ($urandom_range(99) < 30) begin
        do word = $urandom_range(WORDS - 1); while (word == scrub_ptr);
        step(1'b1, 1'b0, word, '0, 1'b1);
      end else begin
        idle(1, 1'b1);
      end
    end
    idle(4, 1'b0);
    if (ack_sbe_count != sbe_words) begin
      fail($sformatf("%0d words corrected, %0d injected", ack_sbe_count, sbe_words));
    end
    // the first words found are kept and not reported on the second pass
    expected = 2 * dbe_words - ((dbe_words < REPORTED_WORDS) ? dbe_words : REPORTED_WORDS);
    if (ack_dbe_count != expected) begin
      fail($sformatf("%0d uncorrectable reports, expected %0d", ack_dbe_count, expected));
    end
    read_all();
  endtask

  task automatic scrub_passes(input int passes);
    int target;
    target = acks + passes * WORDS;
    while (acks < target) idle(1, 1'b1);
    idle(4, 1'b0);
  endtask

  task automatic upset_lane(input int word, input int lane);
    inject(word, lane_base(lane) + 2);
    inject(word, lane_base(lane) + 7);
  endtask

  task automatic expect_reports(input int expected, input string what);
    if (ack_dbe_count != expected) begin
      fail($sformatf(
           "%0s: %0d uncorrectable scrub reports, expected %0d", what, ack_dbe_count, expected));
    end
  endtask

  // One double-bit upset left in place is reported by the first scrub that
  // finds it and never by the scrubs after it, while every functional read of
  // the word still flags it. A write, or a new bad lane, makes the next scrub
  // report the word again.
  task automatic test_dbe_once();
    int word;
    int reads_before;
    fill();
    word = WORDS / 3;
    upset_lane(word, 0);
    for (int pass = 0; pass < 3; pass++) begin
      scrub_passes(1);
      reads_before = read_dbe_count;
      read(word);
      idle(2, 1'b0);
      if (read_dbe_count != reads_before + 1)
        fail($sformatf("read %0d of word %0d not flagged", pass, word));
    end
    expect_reports(1, "one word, three passes");

    write(word, random_data());
    upset_lane(word, 0);
    scrub_passes(2);
    expect_reports(2, "rewritten and upset again");

    upset_lane(word, LANES - 1);
    scrub_passes(2);
    expect_reports((LANES > 1) ? 3 : 2, "second lane upset");

    // a write that overtakes the scrub of the kept word leaves it forgotten
    scrub_to(word);
    step(1'b0, 1'b0, 0, '0, 1'b1);
    write(word, random_data());
    idle(3, 1'b0);
    upset_lane(word, 0);
    scrub_passes(1);
    expect_reports((LANES > 1) ? 4 : 3, "write during the scrub, then upset");
    read_all();
  endtask

  // Several words with upsets left in place. Only REPORTED_WORDS of them are
  // kept, so the rest are reported on every pass until a write frees an entry.
  task automatic test_dbe_words();
    int words [6];
    int extra;
    fill();
    foreach (words[index]) words[index] = (index * WORDS) / 6 + 1;

    upset_lane(words[0], 0);
    upset_lane(words[1], LANES - 1);
    scrub_passes(3);
    expect_reports(2, "two words, three passes");

    for (int index = 2; index < 6; index++) upset_lane(words[index], 0);
    scrub_passes(1);
    expect_reports(6, "six words, first pass");
    scrub_passes(2);
    extra = 6 - REPORTED_WORDS;
    expect_reports(6 + 2 * extra, "six words, two more passes");

    // the write frees an entry for the next word found
    write(words[0], random_data());
    scrub_passes(2);
    expect_reports(6 + 3 * extra + (extra - 1), "one word rewritten");
    for (int index = 0; index < 6; index++) begin
      read(words[index]);
      idle(2, 1'b0);
    end
    read_all();
  endtask

  // every ordering of a functional access against the scrub of one word
  task automatic test_race();
    int word;
    bit [DATA_W-1:0] data;
    fill();
    for (int scenario = 0; scenario < 7; scenario++) begin
      for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
        word = scrub_ptr;
        data = random_data();
        inject(word, $urandom_range(CODE_W - 1));
        step(1'b0, 1'b0, 0, '0, 1'b1);
        case (scenario)
          // write to the word right after the scrub read
          0: begin
            write(word, data);
            idle(3, 1'b0);
          end
          // write while the corrected word waits for a free slot
          1: begin
            read(next_word(word));
            write(word, data);
            idle(3, 1'b0);
          end
          // write after the slot was held busy for a while
          2: begin
            idle(1, 1'b0);
            read(next_word(word));
            read(next_word(word));
            write(word, data);
            idle(3, 1'b0);
          end
          // write to another word, so the write-back goes ahead
          3: begin
            write(next_word(word), data);
            idle(3, 1'b0);
          end
          // read of the word while it is being scrubbed
          4: begin
            read(word);
            idle(3, 1'b0);
          end
          // write to the word just after the write-back
          5: begin
            idle(1, 1'b0);
            idle(1, 1'b0);
            write(word, data);
            idle(3, 1'b0);
          end
          // busy slots only, the write-back waits for the first free one
          default: begin
            idle(1, 1'b0);
            repeat (5) read(next_word(word));
            idle(3, 1'b0);
          end
        endcase
        read(word);
        idle(2, 1'b0);
      end
    end
    if (write_backs == 0) fail("no scrub write-back happened");
    read_all();
  endtask

  task automatic test_wrap();
    int expected;
    fill();
    scrub_order.delete();
    while (acks < 2 * WORDS + 5) idle(1, 1'b1);
    idle(4, 1'b0);
    expected = 0;
    foreach (scrub_order[index]) begin
      if (scrub_order[index] != expected) begin
        fail($sformatf("ack %0d for word %0d, expected %0d", index, scrub_order[index], expected));
      end
      expected = next_word(expected);
    end
  endtask

  // words with random contents and upsets read back as clean zeros after initialization
  task automatic test_init();
    fill();
    for (int word = 0; word < WORDS; word++) begin
      if (word % 3 == 0) inject(word, $urandom_range(CODE_W - 1));
      if (word % 3 == 1) begin
        inject(word, lane_base(0) + 3);
        inject(word, lane_base(0) + 4);
      end
    end
    reset_request = 1'b1;
    random_traffic_in_reset(2);
    reset_request = 1'b0;
    while (init_left != 0) idle(1, 1'b1);
    read_all();
    if (reads_checked != WORDS) fail($sformatf("%0d of %0d words read", reads_checked, WORDS));
    while (acks < WORDS) idle(1, 1'b1);
    idle(4, 1'b0);
    if (ack_sbe_count != 0 || ack_dbe_count != 0) fail("scrub after initialization found errors");
  endtask

  // reset in mid-traffic and mid-scrub, then an access in the first cycle after it
  task automatic test_reset();
    fill();
    for (int trial = 0; trial < 12; trial++) begin
      random_traffic($urandom_range(5, 60), 60);
      reset_request = 1'b1;
      step(1'b1, 1'b1, $urandom_range(WORDS - 1), random_data(), 1'b1);
      random_traffic_in_reset($urandom_range(1, 3));
      reset_request = 1'b0;
      while (init_left != 0) idle(1, $urandom_range(1) == 1);
      if (trial % 2 == 0) read($urandom_range(WORDS - 1));
      else write($urandom_range(WORDS - 1), random_data());
      if (scrub_ptr != 0) fail("scrub pointer not reset");
    end
    random_traffic(200, 60);
    read_all();
  endtask

  // writes and reads offered in reset must have no effect
  task automatic random_traffic_in_reset(input int cycles);
    repeat (cycles) begin
      step(1'b1, $urandom_range(1) == 1, $urandom_range(WORDS - 1), random_data(), 1'b1);
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    acks = 0;
    ack_sbe_count = 0;
    ack_dbe_count = 0;
    reads_checked = 0;
    write_backs = 0;
    ack_due = 1'b0;
    scrub_state = MODEL_IDLE;
    scrub_ptr = 0;
    init_left = WORDS;
    init_cycles = 0;
    scrub_raced = 1'b0;
    read_pipe[0] = '{default: 0};
    read_pipe[1] = '{default: 0};
    foreach (written[word]) written[word] = 1'b0;
    foreach (flips[word]) flips[word] = '0;
    rst_n = 1'b0;
    reset_request = 1'b1;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    scrub_req = 1'b0;
    void'($value$plusargs("test=%s", name));

    wait (run);
    reset(3);
    case (name)
      "ecc_ram_traffic": test_traffic();
      "ecc_ram_errors": test_errors();
      "ecc_ram_scrub": test_scrub();
      "ecc_ram_race": test_race();
      "ecc_ram_wrap": test_wrap();
      "ecc_ram_init": test_init();
      "ecc_ram_dbe_once": test_dbe_once();
      "ecc_ram_dbe_words": test_dbe_words();
      default: test_reset();
    endcase
    idle(4, 1'b0);
    $display("%m: %0d reads checked, %0d scrub acks, %0d corrected, %0d uncorrectable, %0d errors",
             reads_checked, acks, ack_sbe_count, ack_dbe_count, errors);
    done = 1'b1;
  end

endmodule
