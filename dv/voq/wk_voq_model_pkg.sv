package wk_voq_model_pkg;
  import wk_pkg::*;

  typedef enum int {
    KIND_MWR,
    KIND_MRD,
    KIND_CPLD,
    KIND_CPL,
    KIND_CFGRD,
    KIND_CFGWR,
    KIND_IOWR
  } kind_e;

  // How the stream into an input is paced. FEED_READY and FEED_PACED hold a
  // beat while ready is low, which a root port's ingress cannot do, so at
  // input 3 the skid checker fails the test if that happens outside the
  // initialization of the store. FEED_HOLD is the physical layer that holds
  // link data behind the receive stream.
  typedef enum int {
    FEED_READY,
    FEED_PACED,
    FEED_LINK,
    FEED_BEAT,
    FEED_HOLD
  } feed_e;

  // One tlp as the testbench sends it. The requester id field (bytes 4 and 5
  // of a request, 8 and 9 of a completion) carries a serial number, so every
  // tlp and the completion made from a request can be told apart.
  class voq_tlp;
    int                  serial;
    kind_e               kind;
    byte unsigned        bytes         [$];
    int                  dest;
    wk_class_e           cls;
    bit                  ro;
    bit                  ido;
    bit                  relaxed;
    bit           [15:0] order_id;
    bit                  good               = 1;
    // a dllp takes link time and a stream cycle and never reaches the store
    bit                  dllp;
    int                  arrival;
    bit                  converted;
    bit                  at_verdict;
    bit                  sent;
    int                  flush_port;
    // ordering position at the output, fixed when the tlp is committed
    int                  posted_before;

    function int beats();
      return (bytes.size() + BEAT_BYTES - 1) / BEAT_BYTES;
    endfunction

    function int length_dw();
      int len = {bytes[2][1:0], bytes[3]};
      return (len == 0) ? 1024 : len;
    endfunction

    function bit has_data();
      return bytes[0][6];
    endfunction

    // data credits the ingress charged
    function int charged();
      return has_data() ? (length_dw() + 3) / 4 : 0;
    endfunction
  endclass

  function automatic voq_tlp make_dllp();
    /* verilator no_inline_task */
    voq_tlp t = new();
    t.dllp = 1;
    repeat (6) t.bytes.push_back(8'h00);
    return t;
  endfunction

  function automatic int serial_of(byte unsigned b[$]);
    /* verilator no_inline_task */
    bit is_cpl = b[0][4:0] == 5'b01010 || b[0][4:0] == 5'b01011;
    return is_cpl ? {b[8], b[9]} : {b[4], b[5]};
  endfunction

  function automatic void put_dw0(ref byte unsigned b[$], input bit [2:0] fmt, input bit [4:0] kind,
                                  input int len, input bit ro, input bit ido, input bit td);
    /* verilator no_inline_task */
    b.push_back({fmt, kind});
    b.push_back({1'b0, 3'b000, 1'b0, ido, 1'b0, 1'b0});
    b.push_back({td, 1'b0, ro, 1'b0, 2'b00, 2'(len >> 8)});
    b.push_back(8'(len));
  endfunction

  function automatic void put_payload(ref byte unsigned b[$], input int len, input int serial,
                                      input bit td);
    /* verilator no_inline_task */
    for (int k = 0; k < 4 * len; k++) begin
      b.push_back(8'(serial * 7 + k * 13 + (k >> 8)));
    end
    if (td) repeat (4) b.push_back(8'hD5);
  endfunction

  function automatic voq_tlp make_mwr(int serial, longint addr, int len, bit ro = 0, bit ido = 0,
                                      bit td = 0);
    /* verilator no_inline_task */
    voq_tlp t = new();
    bit four = addr[63:32] != 0;
    t.serial = serial;
    t.kind = KIND_MWR;
    t.cls = CLS_P;
    put_dw0(t.bytes, four ? FMT_4DW_DATA : FMT_3DW_DATA, TYPE_MEM, len, ro, ido, td);
    t.bytes.push_back(8'(serial >> 8));
    t.bytes.push_back(8'(serial));
    t.bytes.push_back(8'h00);
    t.bytes.push_back((len == 1) ? 8'h0F : 8'hFF);
    if (four) begin
      for (int k = 7; k >= 4; k--) t.bytes.push_back(8'(addr >> (8 * k)));
    end
    for (int k = 3; k >= 0; k--)
    t.bytes.push_back(8'(addr >> (8 * k)) & ((k == 0) ? 8'hFC : 8'hFF));
    put_payload(t.bytes, len, serial, td);
    return t;
  endfunction

  function automatic voq_tlp make_mrd(int serial, longint addr, int len, bit [3:0] first_be = 4'hF,
                                      bit [3:0] last_be = 4'hF, bit ido = 0);
    /* verilator no_inline_task */
    voq_tlp t = new();
    bit four = addr[63:32] != 0;
    t.serial = serial;
    t.kind = KIND_MRD;
    t.cls = CLS_NP;
    put_dw0(t.bytes, four ? FMT_4DW_NODATA : FMT_3DW_NODATA, TYPE_MEM, len, 0, ido, 0);
    t.bytes.push_back(8'(serial >> 8));
    t.bytes.push_back(8'(serial));
    t.bytes.push_back(8'(serial * 3));
    t.bytes.push_back({(len == 1) ? 4'h0 : last_be, first_be});
    if (four) begin
      for (int k = 7; k >= 4; k--) t.bytes.push_back(8'(addr >> (8 * k)));
    end
    for (int k = 3; k >= 0; k--)
    t.bytes.push_back(8'(addr >> (8 * k)) & ((k == 0) ? 8'hFC : 8'hFF));
    return t;
  endfunction

  function automatic voq_tlp make_cfg(int serial, bit write, bit [7:0] bus);
    /* verilator no_inline_task */
    voq_tlp t = new();
    t.serial = serial;
    t.kind = write ? KIND_CFGWR : KIND_CFGRD;
    t.cls = CLS_NP;
    put_dw0(t.bytes, write ? FMT_3DW_DATA : FMT_3DW_NODATA, TYPE_CFG1, 1, 0, 0, 0);
    t.bytes.push_back(8'(serial >> 8));
    t.bytes.push_back(8'(serial));
    t.bytes.push_back(8'(serial + 1));
    t.bytes.push_back(8'h0F);
    t.bytes.push_back(bus);
    t.bytes.push_back(8'h08);
    t.bytes.push_back(8'h00);
    t.bytes.push_back(8'h10);
    if (write) put_payload(t.bytes, 1, serial, 0);
    return t;
  endfunction

  function automatic voq_tlp make_iowr(int serial);
    /* verilator no_inline_task */
    voq_tlp t = new();
    t.serial = serial;
    t.kind = KIND_IOWR;
    t.cls = CLS_NP;
    put_dw0(t.bytes, FMT_3DW_DATA, TYPE_IO, 1, 0, 0, 0);
    t.bytes.push_back(8'(serial >> 8));
    t.bytes.push_back(8'(serial));
    t.bytes.push_back(8'h05);
    t.bytes.push_back(8'h03);
    repeat (3) t.bytes.push_back(8'h00);
    t.bytes.push_back(8'h40);
    put_payload(t.bytes, 1, serial, 0);
    return t;
  endfunction

  function automatic voq_tlp make_cpl(int serial, int len, bit [6:0] lower, int count, bit ro = 0,
                                      bit ido = 0, bit td = 0);
    /* verilator no_inline_task */
    voq_tlp t = new();
    t.serial = serial;
    t.kind = (len == 0) ? KIND_CPL : KIND_CPLD;
    t.cls = CLS_CPL;
    put_dw0(t.bytes, (len == 0) ? FMT_3DW_NODATA : FMT_3DW_DATA, TYPE_CPL, len, ro, ido, td);
    t.bytes.push_back(8'h05);
    t.bytes.push_back(8'h00);
    t.bytes.push_back({3'b000, 1'b0, 4'(count >> 8)});
    t.bytes.push_back(8'(count));
    t.bytes.push_back(8'(serial >> 8));
    t.bytes.push_back(8'(serial));
    t.bytes.push_back(8'(serial + 9));
    t.bytes.push_back({1'b0, lower});
    put_payload(t.bytes, len, serial, td);
    return t;
  endfunction

  // Credits a tlp reserves as it stands in the store: one header credit and
  // its payload rounded up to 16-byte data credits.
  function automatic void tlp_need(voq_tlp t, output int hdr, output int data);
    hdr  = 1;
    data = t.charged();
  endfunction

  function automatic int header_bytes(voq_tlp t);
    return t.bytes[0][5] ? 16 : 12;
  endfunction

  // One piece of a split tlp: the original header with the fields that the
  // Base Specification ties to the payload rewritten for the piece.
  function automatic voq_tlp make_piece(voq_tlp t, int offset, int size, bit first, bit last);
    /* verilator no_inline_task */
    voq_tlp p = new();
    int head = header_bytes(t);
    int len = size / 4;
    p.serial = t.serial;
    p.kind = t.kind;
    p.cls = t.cls;
    p.dest = t.dest;
    p.ro = t.ro;
    p.ido = t.ido;
    p.relaxed = t.relaxed;
    p.order_id = t.order_id;
    p.good = t.good;
    for (int k = 0; k < head; k++) p.bytes.push_back(t.bytes[k]);
    p.bytes[2] = {t.bytes[2][7:2], 2'(len >> 8)};
    p.bytes[3] = 8'(len);
    if (t.kind == KIND_MWR) begin
      // address of the piece, and byte enables that are full inside the tlp
      longint addr = 0;
      bit [3:0] first_be = t.bytes[7][3:0];
      bit [3:0] last_be = t.bytes[7][7:4];
      bit [3:0] piece_first = first ? first_be : 4'hF;
      bit [3:0] piece_last = last ? last_be : 4'hF;
      for (int k = 8; k < head; k++) addr = (addr << 8) | longint'(t.bytes[k]);
      addr = (addr & ~longint'(3)) + offset;
      for (int k = head - 1; k >= 8; k--) begin
        p.bytes[k] = 8'(addr);
        addr = addr >> 8;
      end
      if (len == 1) begin
        piece_first = (first && last) ? first_be : first ? first_be : last_be;
        piece_last  = 4'h0;
      end
      p.bytes[7] = {piece_last, piece_first};
    end else begin
      // byte count still to come from the first byte of the piece, and the
      // address of that byte modulo 128
      int lower = t.bytes[11] & 8'h7F;
      int count = {t.bytes[6][3:0], t.bytes[7]};
      int start = (lower & ~3) + offset;
      if (count == 0) count = 4096;
      if (!first) begin
        count = count - (start - lower);
        p.bytes[11] = 8'(start % 128);
      end
      p.bytes[6] = {t.bytes[6][7:4], 4'(count >> 8)};
      p.bytes[7] = 8'(count);
    end
    for (int k = 0; k < size; k++) p.bytes.push_back(t.bytes[head+offset+k]);
    return p;
  endfunction

  // The pieces that a tlp becomes when its egress has the given mps and
  // completion boundary. A memory write is cut at multiples of the mps. A
  // completion ends its first piece at the last multiple of the boundary
  // within one mps of its dword-aligned start, and every later piece is one
  // mps long. A tlp with a digest is never cut.
  function automatic void split_tlp(voq_tlp t, int mps_bytes, int rcb_bytes, ref voq_tlp pieces[$]);
    int total;
    int offset;
    int first_size;
    int start;
    pieces.delete();
    total = 4 * t.length_dw();
    if (!(t.kind == KIND_MWR || t.kind == KIND_CPLD) || !t.has_data() || t.bytes[2][7] ||
        total <= mps_bytes) begin
      pieces.push_back(t);
      return;
    end
    if (t.kind == KIND_MWR) begin
      start = {t.bytes[header_bytes(t)-2][0], t.bytes[header_bytes(t)-1]} & 'h1FC;
      first_size = mps_bytes - (start % mps_bytes);
    end else begin
      start = t.bytes[11] & 8'h7C;
      first_size = mps_bytes - (start % rcb_bytes);
    end
    offset = 0;
    while (offset < total) begin
      int size;
      size = (offset == 0) ? first_size : mps_bytes;
      if (size > total - offset) size = total - offset;
      pieces.push_back(make_piece(t, offset, size, offset == 0, offset + size == total));
      offset += size;
    end
  endfunction

  function automatic int split_bytes(wk_mps_e split);
    /* verilator no_inline_task */
    case (split)
      MPS_128: return 128;
      MPS_256: return 256;
      default: return 512;
    endcase
  endfunction

  // Unsupported request completion for a request, from the Base
  // Specification's completion rules (byte count and lower address of a
  // memory read, 4 for other requests). IDO is kept only when IDO Completion
  // Enable of the port that the completion goes to is set.
  function automatic void ur_bytes(voq_tlp req, int port, bit ido_enable, voq_tlp cpl);
    int count;
    int lower;
    bit [3:0] first_be = req.bytes[7][3:0];
    bit [3:0] last_be = req.bytes[7][7:4];
    cpl.bytes.delete();
    if (req.kind == KIND_MRD) begin
      int len = req.length_dw();
      int lead;
      int trail;
      lead = first_be[0] ? 0 : first_be[1] ? 1 : first_be[2] ? 2 : first_be[3] ? 3 : 0;
      if (len == 1) begin
        // span of the enabled bytes
        int top;
        top   = first_be[3] ? 3 : first_be[2] ? 2 : first_be[1] ? 1 : 0;
        count = (first_be == 0) ? 1 : top - lead + 1;
      end else begin
        trail = last_be[3] ? 0 : last_be[2] ? 1 : last_be[1] ? 2 : 3;
        count = 4 * len - lead - trail;
      end
      lower = ((req.bytes[0][5] ? req.bytes[15] : req.bytes[11]) & 8'h7C) | lead;
    end else begin
      count = 4;
      lower = 0;
    end
    cpl.bytes.push_back(8'h0A);
    cpl.bytes.push_back((req.bytes[1] & 8'h70) | (ido_enable ? req.bytes[1] & 8'h04 : 8'h00));
    cpl.bytes.push_back(req.bytes[2] & 8'h30);
    cpl.bytes.push_back(8'h00);
    cpl.bytes.push_back(8'h00);
    cpl.bytes.push_back(8'((port + 1) << 3));
    cpl.bytes.push_back({3'b001, 1'b0, 4'(count >> 8)});
    cpl.bytes.push_back(8'(count));
    cpl.bytes.push_back(req.bytes[4]);
    cpl.bytes.push_back(req.bytes[5]);
    cpl.bytes.push_back(req.bytes[6]);
    cpl.bytes.push_back(8'(lower));
  endfunction

  function automatic int hash3(bit [15:0] id);
    /* verilator no_inline_task */
    return (id[2:0] ^ id[5:3] ^ id[8:6] ^ id[11:9] ^ id[14:12] ^ {2'b00, id[15]});
  endfunction

endpackage
