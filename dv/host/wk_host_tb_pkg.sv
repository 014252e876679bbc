package wk_host_tb_pkg;
  import wk_pkg::*;

  typedef logic [7:0] byte_q_t[$];

  localparam logic [15:0] HOST_ID = 16'h0000;

  // address map of the bench
  localparam logic [63:0] MEM_WINDOW = 64'h0000_0000_8000_0000;
  localparam logic [63:0] MEM_STRIDE = 64'h0000_0000_0100_0000;
  localparam logic [63:0] PREF_WINDOW = 64'h0000_0010_0000_0000;
  localparam logic [63:0] PREF_STRIDE = 64'h0000_0001_0000_0000;
  localparam logic [63:0] UNMAPPED = 64'h0000_0000_4000_0000;

  function automatic logic [7:0] sec_bus_of(input int port);
    return 8'(1 + port * 8);
  endfunction

  // a tlp as a byte string, header first
  class tlp_t;
    logic [7:0] bytes[$];
    wk_tlp_meta_t meta;
    int port;
    int cycle;

    function automatic logic [7:0] b(input int index);
      return bytes[index];
    endfunction

    function automatic logic [2:0] fmt();
      return bytes[0][7:5];
    endfunction

    function automatic logic [4:0] kind();
      return bytes[0][4:0];
    endfunction

    function automatic int hdr_bytes();
      return bytes[0][5] ? 16 : 12;
    endfunction

    function automatic int length();
      int value;
      value = {bytes[2][1:0], bytes[3]};
      return (value == 0) ? 1024 : value;
    endfunction

    function automatic int dwords();
      return bytes[0][6] ? length() : 0;
    endfunction

    function automatic logic [15:0] requester_id();
      return {bytes[4], bytes[5]};
    endfunction

    function automatic logic [7:0] tag();
      return bytes[6];
    endfunction

    function automatic logic [3:0] first_be();
      return bytes[7][3:0];
    endfunction

    function automatic logic [3:0] last_be();
      return bytes[7][7:4];
    endfunction

    function automatic logic [63:0] address();
      if (bytes[0][5]) begin
        return {
          bytes[8],
          bytes[9],
          bytes[10],
          bytes[11],
          bytes[12],
          bytes[13],
          bytes[14],
          bytes[15][7:2],
          2'b00
        };
      end
      return {32'h0, bytes[8], bytes[9], bytes[10], bytes[11][7:2], 2'b00};
    endfunction

    function automatic logic ro();
      return bytes[2][5];
    endfunction

    function automatic logic ido();
      return bytes[1][2];
    endfunction

    function automatic logic ep();
      return bytes[2][6];
    endfunction

    function automatic logic [15:0] completer_id();
      return {bytes[4], bytes[5]};
    endfunction

    function automatic logic [2:0] status();
      return bytes[6][7:5];
    endfunction

    function automatic int byte_count();
      int value;
      value = {bytes[6][3:0], bytes[7]};
      return (value == 0) ? 4096 : value;
    endfunction

    function automatic logic [15:0] cpl_requester_id();
      return {bytes[8], bytes[9]};
    endfunction

    function automatic logic [7:0] cpl_tag();
      return bytes[10];
    endfunction

    function automatic logic [6:0] lower_address();
      return bytes[11][6:0];
    endfunction

    function automatic logic [25:0] cfg_target();
      return {bytes[8], bytes[9], bytes[10][3:0], bytes[11][7:2]};
    endfunction

    function automatic logic [7:0] payload(input int index);
      return bytes[hdr_bytes()+index];
    endfunction

    function automatic int beats();
      return (bytes.size() + 15) / 16;
    endfunction

    function automatic logic [127:0] beat(input int index);
      logic [127:0] value;
      value = '0;
      for (int k = 0; k < 16; k++) begin
        if (16 * index + k < bytes.size()) value[8*k+:8] = bytes[16*index+k];
      end
      return value;
    endfunction

    function automatic int end_bytes();
      int rest;
      rest = bytes.size() % 16;
      return (rest == 0) ? 16 : rest;
    endfunction
  endclass

  function automatic void put_dw(ref logic [7:0] bytes[$], input logic [31:0] value);
    bytes.push_back(value[31:24]);
    bytes.push_back(value[23:16]);
    bytes.push_back(value[15:8]);
    bytes.push_back(value[7:0]);
  endfunction

  // memory write or read request as a requester below a root port sends it
  function automatic tlp_t make_mem_request(
      input logic write, input logic [63:0] addr, input int dwords, input logic [3:0] first_be,
      input logic [3:0] last_be, input logic [15:0] rid, input logic [7:0] tag, input logic ido,
      input logic [7:0] data[$]);
    tlp_t tlp;
    logic wide;
    tlp  = new();
    wide = addr[63:32] != 0;
    put_dw(tlp.bytes, {
           1'b0, write, wide, 5'b00000, 5'b00000, ido, 2'b00, 1'b0, 1'b0, 2'b00, 2'b00, 10'(dwords)
           });
    put_dw(tlp.bytes, {rid, tag, last_be, first_be});
    if (wide) put_dw(tlp.bytes, addr[63:32]);
    put_dw(tlp.bytes, {addr[31:2], 2'b00});
    if (write) foreach (data[k]) tlp.bytes.push_back(data[k]);
    return tlp;
  endfunction

  function automatic tlp_t make_completion(input logic [2:0] status, input int byte_count,
                                           input logic [15:0] completer, input logic [15:0] rid,
                                           input logic [7:0] tag, input logic [6:0] lower,
                                           input logic poisoned, input logic [7:0] data[$]);
    tlp_t tlp;
    int   dwords;
    tlp = new();
    dwords = data.size() / 4;
    put_dw(tlp.bytes, {
           (dwords != 0) ? 3'b010 : 3'b000, 5'b01010, 8'h00, 1'b0, poisoned, 4'h0, 10'(dwords)});
    put_dw(tlp.bytes, {completer, status, 1'b0, 12'(byte_count)});
    put_dw(tlp.bytes, {rid, tag, 1'b0, lower});
    foreach (data[k]) tlp.bytes.push_back(data[k]);
    return tlp;
  endfunction

  // a tlp digest of four arbitrary bytes after the payload, with TD set
  function automatic void add_digest(tlp_t tlp);
    tlp.bytes[2][7] = 1'b1;
    for (int k = 0; k < 4; k++) tlp.bytes.push_back(8'($urandom));
  endfunction

  // contents of the memory behind a root port before anything is written
  function automatic logic [7:0] backing_byte(input logic [63:0] addr);
    logic [31:0] mix;
    mix = addr[31:0] ^ {addr[63:32]} ^ 32'h9E37_79B9;
    mix = mix ^ (mix >> 13);
    mix = mix * 32'h5BD1_E995;
    return mix[15:8] ^ mix[31:24];
  endfunction

  // axi beat addresses of a burst
  function automatic logic [63:0] beat_address(input logic [63:0] addr, input int len,
                                               input int size, input logic [1:0] burst,
                                               input int beat);
    logic [63:0] bytes;
    logic [63:0] aligned;
    logic [63:0] container;
    logic [63:0] lower;
    bytes   = 64'(1) << size;
    aligned = addr & ~(bytes - 1);
    if (burst == 2'b00 || beat == 0) return addr;
    if (burst == 2'b01) return aligned + 64'(beat) * bytes;
    container = bytes * 64'(len + 1);
    lower     = addr & ~(container - 1);
    return lower + ((aligned - lower + 64'(beat) * bytes) % container);
  endfunction

  // byte lanes a beat may carry
  function automatic logic [15:0] beat_lanes(input logic [63:0] addr, input int size);
    logic [63:0] bytes;
    logic [15:0] lanes;
    bytes = 64'(1) << size;
    lanes = '0;
    for (int k = 0; k < 16; k++) begin
      if (k >= int'(addr[3:0]) && k < int'((addr & ~(bytes - 1)) % 16 + bytes)) lanes[k] = 1'b1;
    end
    return lanes;
  endfunction

  // expected memory writes of an axi write burst
  typedef struct {
    logic [63:0] addr;
    int          dwords;
    logic [3:0]  first_be;
    logic [3:0]  last_be;
    logic [7:0]  data[$];
  } mem_write_t;

  // Strobed bytes in the active lanes, taken in beat order, form runs of
  // consecutive addresses, and each run is cut at every multiple of 512. A
  // run of a FIXED burst never continues into the next beat, even where the
  // next beat's bytes follow on, because such a burst gives one write or more
  // per beat.
  function automatic void split_write(input logic [63:0] addr, input int len, input int size,
                                      input logic [1:0] burst, input logic [127:0] data[$],
                                      input logic [15:0] strb[$], ref mem_write_t writes[$]);
    logic [63:0] byte_addr [$];
    logic [ 7:0] byte_value[$];
    int          byte_beat [$];
    int          first;
    for (int beat = 0; beat <= len; beat++) begin
      logic [63:0] beat_addr;
      logic [15:0] lanes;
      beat_addr = beat_address(addr, len, size, burst, beat);
      lanes = beat_lanes(beat_addr, size);
      for (int lane = 0; lane < 16; lane++) begin
        if (!lanes[lane] || !strb[beat][lane]) continue;
        byte_addr.push_back({beat_addr[63:4], 4'(lane)});
        byte_value.push_back(data[beat][8*lane+:8]);
        byte_beat.push_back(beat);
      end
    end
    first = 0;
    while (first < byte_addr.size()) begin
      mem_write_t        cur;
      int                last;
      logic       [63:0] dw_first;
      logic       [63:0] dw_last;
      last = first;
      while (last + 1 < byte_addr.size() && byte_addr[last+1] == byte_addr[last] + 1 &&
             byte_addr[last+1][8:0] != 0 && (burst != 2'b00 || byte_beat[last+1] == byte_beat[last]))
      last++;
      dw_first     = byte_addr[first] >> 2;
      dw_last      = byte_addr[last] >> 2;
      cur.addr     = dw_first << 2;
      cur.dwords   = int'(dw_last - dw_first) + 1;
      cur.first_be = 4'hF << byte_addr[first][1:0];
      cur.last_be  = 4'hF >> (2'd3 - byte_addr[last][1:0]);
      if (cur.dwords == 1) cur.first_be = cur.first_be & cur.last_be;
      for (int k = 0; k < int'(byte_addr[first][1:0]); k++) cur.data.push_back(8'h00);
      for (int k = first; k <= last; k++) cur.data.push_back(byte_value[k]);
      while (cur.data.size() < 4 * cur.dwords) cur.data.push_back(8'h00);
      writes.push_back(cur);
      first = last + 1;
    end
  endfunction

endpackage
