package wk_switch_out_pkg;

  // class members are read through handles, which lint does not follow, and the
  // bench's classes live in its package
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  import wk_pkg::*;
  import wk_reg_pkg::*;

  typedef enum int {
    KIND_MWR,
    KIND_MRD,
    KIND_CPLD,
    KIND_CPL,
    KIND_MSG,
    KIND_MSGD,
    KIND_CFGWR
  } kind_e;

  class piece_c;
    byte unsigned bytes[$];
  endclass

  // one tlp as generated, and as expected at its output
  class tlp_c;
    kind_e        kind;
    int           src;
    int           dst;
    int           seq;
    wk_class_e    cls;
    wk_mps_e      split;
    byte unsigned bytes      [$];
    bit           discard;
    bit           corrupt;
    bit           rejected;
    int           count_port;
    wk_discard_e  count_kind;
    piece_c       pieces     [$];
    int           next_piece;

    function int nbeats();
      return (bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    function bit with_data();
      return bytes[0][6];
    endfunction

    function int hdr_dw();
      return bytes[0][5] ? 4 : 3;
    endfunction

    function int len_dw();
      int length;
      if (!with_data()) return 0;
      length = int'({bytes[2][1:0], bytes[3]});
      return (length == 0) ? 1024 : length;
    endfunction

    function bit digest();
      return bytes[2][7];
    endfunction
  endclass

  // big-endian field helpers on a byte list
  function automatic void put16(ref byte unsigned b[$], input int at, input int value);
    b[at]   = value[15:8];
    b[at+1] = value[7:0];
  endfunction

  function automatic int get16(ref byte unsigned b[$], input int at);
    return int'({b[at], b[at+1]});
  endfunction

  // the source input and a sequence number travel in bytes 4 and 5 (requester or
  // completer id) and in the tag
  function automatic int tag_offset(ref byte unsigned b[$]);
    return (b[0][4:0] == TYPE_CPL || b[0][4:0] == TYPE_CPL_LOCKED) ? 10 : 6;
  endfunction

  function automatic int tlp_src(ref byte unsigned b[$]);
    return get16(b, 4) >> 12;
  endfunction

  function automatic int tlp_seq(ref byte unsigned b[$]);
    return int'({b[tag_offset(b)], 12'(get16(b, 4))});
  endfunction

  function automatic int urand(input int low, input int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  // a tlp of the given kind, with its own address or lower address and payload
  function automatic tlp_c make_tlp(input kind_e kind, input int src, input int dst, input int seq,
                                    input int len_dw, input bit four_dw, input bit digest,
                                    input int offset);
    tlp_c t;
    int   hdr;
    int   address;
    int   byte_count;
    t = new();
    t.kind = kind;
    t.src = src;
    t.dst = dst;
    t.seq = seq;
    hdr = 3;
    case (kind)
      KIND_MWR: begin
        hdr = four_dw ? 4 : 3;
        t.bytes.push_back({four_dw ? FMT_4DW_DATA : FMT_3DW_DATA, TYPE_MEM});
        t.cls = CLS_P;
      end
      KIND_MRD: begin
        hdr = four_dw ? 4 : 3;
        t.bytes.push_back({four_dw ? FMT_4DW_NODATA : FMT_3DW_NODATA, TYPE_MEM});
        t.cls = CLS_NP;
      end
      KIND_CPLD: begin
        t.bytes.push_back({FMT_3DW_DATA, TYPE_CPL});
        t.cls = CLS_CPL;
      end
      KIND_CPL: begin
        t.bytes.push_back({FMT_3DW_NODATA, TYPE_CPL});
        t.cls  = CLS_CPL;
        len_dw = 0;
      end
      KIND_MSG: begin
        hdr = 4;
        t.bytes.push_back({FMT_4DW_NODATA, 5'b10000 | 5'(urand(0, 4))});
        t.cls  = CLS_P;
        len_dw = 0;
      end
      KIND_MSGD: begin
        hdr = 4;
        t.bytes.push_back({FMT_4DW_DATA, 5'b10000 | 5'(urand(0, 4))});
        t.cls = CLS_P;
      end
      default: begin
        t.bytes.push_back({FMT_3DW_DATA, TYPE_CFG0});
        t.cls  = CLS_NP;
        len_dw = 1;
      end
    endcase
    if (kind == KIND_MRD) begin
      // a read carries no payload, its length field is the request size
      t.bytes.push_back({5'b0, 1'(urand(0, 1)), 2'b0});
      t.bytes.push_back({digest, 1'b0, 1'(urand(0, 1)), 5'b0});
      t.bytes.push_back(8'(urand(1, 128)));
    end else begin
      t.bytes.push_back({5'b0, 1'(urand(0, 1)), 2'b0});
      t.bytes.push_back({digest, 1'(urand(0, 7) == 0), 1'(urand(0, 1)), 3'b0, 2'(len_dw >> 8)});
      t.bytes.push_back(8'(len_dw));
    end
    for (int k = 4; k < 4 * hdr; k++) t.bytes.push_back(8'($urandom));
    put16(t.bytes, 4, (src << 12) | (seq & 32'hFFF));
    t.bytes[6] = 8'(seq >> 12);

    case (kind)
      KIND_MWR, KIND_MRD: begin
        // keep inside the 4 KB page with the offset as the dword address
        address = offset << 2;
        t.bytes[7] = {
          (kind == KIND_MWR && len_dw == 1) ? 4'h0 : 4'(urand(1, 15)), 4'(urand(1, 15))
        };
        if (hdr == 4) begin
          t.bytes[8]  = 8'(urand(1, 255));
          t.bytes[14] = {t.bytes[14][7:4], 4'(address >> 8)};
          t.bytes[15] = {6'(address >> 2), 2'b00};
        end else begin
          t.bytes[10] = {t.bytes[10][7:4], 4'(address >> 8)};
          t.bytes[11] = {6'(address >> 2), 2'b00};
        end
      end
      KIND_CPLD, KIND_CPL: begin
        // completer id carries the source, requester id and tag are free
        put16(t.bytes, 4, (src << 12) | (seq & 32'hFFF));
        t.bytes[10] = 8'(seq >> 12);
        t.bytes[11] = {1'b0, 7'(offset)};
        byte_count  = (kind == KIND_CPLD) ? 4 * len_dw - (offset & 3) + 4 * urand(0, 3) : 4;
        t.bytes[6]  = {3'b000, 1'b0, 4'(byte_count >> 8)};
        t.bytes[7]  = 8'(byte_count);
        if (kind == KIND_CPL) t.bytes[6][7:5] = CPL_UR;
      end
      KIND_CFGWR: begin
        t.bytes[7] = {4'h0, 4'hF};
        t.bytes[11][1:0] = 2'b00;
      end
      default: ;
    endcase

    for (int k = 0; k < 4 * len_dw; k++) t.bytes.push_back(8'($urandom));
    if (digest) for (int k = 0; k < 4; k++) t.bytes.push_back(8'($urandom));
    return t;
  endfunction

  typedef piece_c piece_list_t[$];

  // pieces on the link, by the splitting rules of the Base Specification
  // (memory writes at boundaries aligned to the split size, read completions at
  // the read completion boundary, no piece larger than the split size)
  function automatic piece_list_t split_model(input tlp_c t, input int rcb_bytes);
    piece_c pieces[$];
    int split_bytes;
    int hdr;
    int len;
    int start;
    int stop;
    int piece_end;
    int delivered;
    int byte_count;
    int lower;
    bit is_mwr;
    bit is_cpld;
    piece_c piece;

    pieces.delete();
    split_bytes = 128 << int'(t.split);
    hdr = t.hdr_dw();
    len = 4 * t.len_dw();
    is_mwr = t.with_data() && t.bytes[0][4:0] == TYPE_MEM;
    is_cpld = t.with_data() && t.bytes[0][4:0] == TYPE_CPL;
    if (!(is_mwr || is_cpld) || len <= split_bytes) begin
      piece = new();
      piece.bytes = t.bytes;
      pieces.push_back(piece);
      return pieces;
    end

    if (is_mwr) begin
      start = hdr == 4 ? int'({t.bytes[14][3:0], t.bytes[15]}) :
                         int'({t.bytes[10][3:0], t.bytes[11]});
      start = start & 32'hFFC;
    end else begin
      start = int'(t.bytes[11][6:0]) & 32'h7C;
    end
    stop = start + len;
    byte_count = int'({t.bytes[6][3:0], t.bytes[7]});
    if (byte_count == 0) byte_count = 4096;
    lower = int'(t.bytes[11][6:0]);
    delivered = 0;

    for (int at = start; at < stop; at = piece_end) begin
      if (is_mwr) piece_end = (at / split_bytes + 1) * split_bytes;
      else piece_end = ((at + split_bytes) / rcb_bytes) * rcb_bytes;
      if (piece_end > stop) piece_end = stop;

      piece = new();
      for (int k = 0; k < 4 * hdr; k++) piece.bytes.push_back(t.bytes[k]);
      piece.bytes[2][7] = 1'b0;
      piece.bytes[2][1:0] = 2'((piece_end - at) / 4 >> 8);
      piece.bytes[3] = 8'((piece_end - at) / 4);
      if (is_mwr) begin
        if (hdr == 4) begin
          piece.bytes[14] = {piece.bytes[14][7:4], 4'(at >> 8)};
          piece.bytes[15] = {6'(at >> 2), piece.bytes[15][1:0]};
        end else begin
          piece.bytes[10] = {piece.bytes[10][7:4], 4'(at >> 8)};
          piece.bytes[11] = {6'(at >> 2), piece.bytes[11][1:0]};
        end
        // byte enables: the first piece keeps the first, the last keeps the last
        begin
          logic [3:0] first_be;
          logic [3:0] last_be;
          first_be = (at == start) ? t.bytes[7][3:0] : 4'hF;
          last_be  = (piece_end == stop) ? t.bytes[7][7:4] : 4'hF;
          if (piece_end - at == 4) begin
            if (at != start) first_be = last_be;
            last_be = 4'h0;
          end
          piece.bytes[7] = {last_be, first_be};
        end
      end else begin
        piece.bytes[6]  = {piece.bytes[6][7:4], 4'((byte_count - delivered) >> 8)};
        piece.bytes[7]  = 8'(byte_count - delivered);
        piece.bytes[11] = {1'b0, (at == start) ? 7'(lower) : 7'(at)};
        delivered += (piece_end - at) - ((at == start) ? (lower & 3) : 0);
      end
      for (int k = at - start; k < piece_end - start; k++) begin
        piece.bytes.push_back(t.bytes[4*hdr+k]);
      end
      pieces.push_back(piece);
    end
    return pieces;
  endfunction

  // credits the pieces take at the link partner
  function automatic void credit_model(input tlp_c t, input int rcb_bytes, input bit host,
                                       output int hdr, output int data);
    piece_c pieces[$];
    hdr  = 0;
    data = 0;
    if (host) begin
      hdr  = 1;
      data = (t.len_dw() + 3) / 4;
      return;
    end
    pieces = split_model(t, rcb_bytes);
    foreach (pieces[k]) begin
      int length;
      hdr += 1;
      if (pieces[k].bytes[0][6]) begin
        length = int'({pieces[k].bytes[2][1:0], pieces[k].bytes[3]});
        data += (length + 3) / 4;
      end
    end
  endfunction

  // a cell as an input's store would send it
  class cell_c;
    logic      [  BEAT_W-1:0] data      [CELL_BEATS];
    bit                       valid     [CELL_BEATS];
    bit                       sop       [CELL_BEATS];
    bit                       eop       [CELL_BEATS];
    bit                       uerr      [CELL_BEATS];
    bit                       kill      [CELL_BEATS];
    logic      [NBYTES_W-1:0] nbytes    [CELL_BEATS];
    int                       used;
    bit                       first;
    bit                       last;
    bit                       granted;
    bit                       packable;
    wk_class_e                cls;
    wk_mps_e                  split;
    int                       need_hdr;
    int                       need_data;
    tlp_c                     tlps      [         $];

    function new();
      used = 0;
      first = 0;
      last = 0;
      granted = 0;
      packable = 0;
      need_hdr = 0;
      need_data = 0;
      for (int beat = 0; beat < CELL_BEATS; beat++) begin
        data[beat] = '0;
        valid[beat] = 0;
        sop[beat] = 0;
        eop[beat] = 0;
        uerr[beat] = 0;
        kill[beat] = 0;
        nbytes[beat] = '0;
      end
    endfunction

    function void put(input tlp_c t, input int beat);
      int at;
      at = used;
      valid[at] = 1;
      sop[at] = beat == 0;
      eop[at] = beat == t.nbeats() - 1;
      nbytes[at] = eop[at] ? NBYTES_W'(t.bytes.size() - BEAT_BYTES * beat) : NBYTES_W'(BEAT_BYTES);
      for (int k = 0; k < BEAT_BYTES; k++) begin
        data[at][8*k+:8] = (BEAT_BYTES * beat + k < t.bytes.size()) ?
            t.bytes[BEAT_BYTES*beat+k] : 8'h00;
      end
      used++;
    endfunction
  endclass

  typedef cell_c cell_list_t[$];

  // segment a tlp behind the tail cell of a virtual output queue, packing small ones
  // into the tail when they fit; returns the cells to append
  function automatic cell_list_t enqueue(input cell_c tail, input tlp_c t, input int need_hdr,
                                         input int need_data, input int pack_hdr,
                                         input int pack_data);
    cell_c cells[$];
    cell_c entry;
    int beats;
    beats = t.nbeats();
    if (beats <= CELL_BEATS && tail != null) begin
      if (tail.packable && !tail.granted && tail.cls == t.cls && tail.used + beats <= CELL_BEATS
          && tail.need_hdr + need_hdr <= pack_hdr && tail.need_data + need_data <= pack_data) begin
        for (int beat = 0; beat < beats; beat++) tail.put(t, beat);
        tail.need_hdr += need_hdr;
        tail.need_data += need_data;
        tail.tlps.push_back(t);
        return cells;
      end
    end
    for (int beat = 0; beat < beats; beat++) begin
      if (beat % CELL_BEATS == 0) begin
        entry = new();
        entry.first = beat == 0;
        entry.last = beat + CELL_BEATS >= beats;
        entry.packable = beats <= CELL_BEATS;
        entry.cls = t.cls;
        entry.split = t.split;
        if (entry.first) begin
          entry.need_hdr  = need_hdr;
          entry.need_data = need_data;
        end
        entry.tlps.push_back(t);
        cells.push_back(entry);
      end
      entry.put(t, beat);
    end
    return cells;
  endfunction

  // expected tlps per input and output, checked as pieces arrive
  class scoreboard_c;
    tlp_c expected[NUM_PORTS][NUM_PORTS][$];
    int rcb_bytes[NUM_PORTS];
    int errors;
    int delivered[NUM_PORTS];
    int nullified[NUM_PORTS];
    int lost[NUM_PORTS];
    int rejected[NUM_PORTS];
    int counted[NUM_PORTS][NUM_DISCARD_KINDS];

    function new();
      errors = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        rcb_bytes[port] = 64;
        delivered[port] = 0;
        nullified[port] = 0;
        lost[port] = 0;
        rejected[port] = 0;
        for (int kind = 0; kind < NUM_DISCARD_KINDS; kind++) counted[port][kind] = 0;
      end
    endfunction

    // a tlp that may go missing did, wholly or after some pieces
    function void missing(input tlp_c t, input int dst);
      if (t.rejected) begin
        rejected[dst]++;
        return;
      end
      if (t.next_piece != 0) nullified[dst]++;
      else lost[dst]++;
      counted[t.count_port][t.count_kind]++;
    endfunction

    function void fail(input string text);
      errors++;
      $error("%0s", text);
    endfunction

    function void add(input tlp_c t);
      expected[t.src][t.dst].push_back(t);
    endfunction

    // entries that can no longer arrive earlier the tlp with this sequence number
    function void skip(input int src, input int dst, input int seq);
      tlp_c t;
      while (expected[src][dst].size() > 0) begin
        t = expected[src][dst][0];
        if (t.seq == seq && !t.discard && !t.rejected) break;
        if (!(t.discard || t.corrupt || t.rejected)) break;
        void'(expected[src][dst].pop_front());
        missing(t, dst);
      end
    endfunction

    // a piece at root port output dst
    function void piece(input int dst, input byte unsigned b[$], input bit nullify);
      tlp_c t;
      int   src;
      int   seq;
      src = tlp_src(b);
      seq = tlp_seq(b);
      if (src >= NUM_PORTS) begin
        fail($sformatf("output %0d: tlp with source %0d", dst, src));
        return;
      end
      skip(src, dst, seq);
      if (expected[src][dst].size() == 0) begin
        fail($sformatf("output %0d: unexpected tlp %0d from %0d", dst, seq, src));
        return;
      end
      t = expected[src][dst][0];
      if (t.seq != seq || t.discard || t.rejected) begin
        fail($sformatf("output %0d: tlp %0d from %0d arrived, %0d expected", dst, seq, src, t.seq));
        return;
      end
      if (nullify) begin
        if (!t.corrupt) begin
          fail($sformatf("output %0d: tlp %0d from %0d nullified", dst, seq, src));
        end
        void'(expected[src][dst].pop_front());
        t.next_piece++;
        missing(t, dst);
        return;
      end
      if (t.pieces.size() == 0) t.pieces = split_model(t, rcb_bytes[dst]);
      if (t.next_piece >= t.pieces.size() || b != t.pieces[t.next_piece].bytes) begin
        fail($sformatf(
             "output %0d: piece %0d of tlp %0d from %0d differs", dst, t.next_piece, seq, src));
        for (int k = 0; k < b.size() && k < 32; k++) begin
          $display(
              "  byte %0d got %02x expected %02x", k, b[k],
              (t.next_piece < t.pieces.size() && k < t.pieces[t.next_piece].bytes.size()) ? t.pieces[t.next_piece].bytes[k] : 0);
        end
        void'(expected[src][dst].pop_front());
        return;
      end
      t.next_piece++;
      if (t.next_piece == t.pieces.size()) begin
        void'(expected[src][dst].pop_front());
        delivered[dst]++;
      end
    endfunction

    // a tlp at the host port: classes may pass posted ones, never the reverse
    function void host(input byte unsigned b[$], input bit nullify);
      tlp_c t;
      int   src;
      int   seq;
      int   index;
      src = tlp_src(b);
      seq = tlp_seq(b);
      if (src >= NUM_PORTS) begin
        fail($sformatf("host: tlp with source %0d", src));
        return;
      end
      index = -1;
      foreach (expected[src][HOST_PORT][k]) begin
        if (index < 0 && expected[src][HOST_PORT][k].seq == seq) index = k;
      end
      if (index < 0 || expected[src][HOST_PORT][index].discard) begin
        fail($sformatf("host: unexpected tlp %0d from %0d", seq, src));
        return;
      end
      t = expected[src][HOST_PORT][index];
      for (int k = 0; k < index; k++) begin
        tlp_c earlier;
        earlier = expected[src][HOST_PORT][k];
        if (!(earlier.discard || earlier.corrupt) &&
            (earlier.cls == t.cls || earlier.cls == CLS_P)) begin
          fail($sformatf("host: tlp %0d from %0d passed tlp %0d", seq, src, earlier.seq));
        end
      end
      if (nullify) begin
        if (!t.corrupt) fail($sformatf("host: tlp %0d from %0d nullified", seq, src));
        t.next_piece++;
        missing(t, HOST_PORT);
      end else if (b != t.bytes) begin
        fail($sformatf("host: tlp %0d from %0d differs", seq, src));
      end else begin
        delivered[HOST_PORT]++;
      end
      expected[src][HOST_PORT].delete(index);
    endfunction

    // entries still waiting toward an output, not counting those that may be lost
    function int pending(input int dst);
      int count;
      count = 0;
      for (int src = 0; src < NUM_PORTS; src++) begin
        foreach (expected[src][dst][k]) begin
          if (!(expected[src][dst][k].discard || expected[src][dst][k].corrupt ||
                expected[src][dst][k].rejected)) begin
            count++;
          end
        end
      end
      return count;
    endfunction

    // at the end, whatever is left must have been allowed to go missing
    function void finish();
      for (int dst = 0; dst < NUM_PORTS; dst++) begin
        for (int src = 0; src < NUM_PORTS; src++) begin
          while (expected[src][dst].size() > 0) begin
            tlp_c t;
            t = expected[src][dst].pop_front();
            if (t.discard || t.corrupt || t.rejected) missing(t, dst);
            else fail($sformatf("output %0d: tlp %0d from %0d never arrived", dst, t.seq, src));
          end
        end
      end
    endfunction
  endclass

  scoreboard_c sb;

  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
