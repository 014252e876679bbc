package wk_peer_table_model_pkg;
  import wk_pkg::*;

  localparam int ENTRIES = 32;

  // a forwarded request as the bench sends it
  typedef struct {
    bit     mem_read;
    bit     write;
    bit     four_dw;
    int     requester;
    int     tag;
    int     length;
    int     first_be;
    int     last_be;
    longint address;
    int     tc;
    int     attr;
    int     src;
  } request_t;

  function automatic logic [BEAT_W-1:0] request_beat(request_t r);
    logic [BEAT_W-1:0] beat = '0;
    logic [2:0] format;
    logic [4:0] kind;
    if (r.mem_read) begin
      format = r.four_dw ? FMT_4DW_NODATA : FMT_3DW_NODATA;
      kind   = TYPE_MEM;
    end else begin
      format = r.write ? FMT_3DW_DATA : FMT_3DW_NODATA;
      kind   = TYPE_CFG0;
    end
    beat[7:0]   = {format, kind};
    beat[15:8]  = {1'b0, 3'(r.tc), 1'b0, 1'(r.attr >> 2), 2'b00};
    beat[23:16] = {2'b00, 2'(r.attr), 2'b00, 2'(r.length >> 8)};
    beat[31:24] = 8'(r.length);
    beat[39:32] = 8'(r.requester >> 8);
    beat[47:40] = 8'(r.requester);
    beat[55:48] = 8'(r.tag);
    beat[63:56] = {4'(r.last_be), 4'(r.first_be)};
    if (r.mem_read && r.four_dw) begin
      for (int k = 0; k < 8; k++) beat[64+8*k+:8] = 8'(r.address >> (8 * (7 - k)));
      beat[127:120] = beat[127:120] & 8'hFC;
    end else begin
      for (int k = 0; k < 4; k++) beat[64+8*k+:8] = 8'(r.address >> (8 * (3 - k)));
      beat[95:88] = beat[95:88] & 8'hFC;
    end
    return beat;
  endfunction

  // lowest enabled byte of the first dword, and unused bytes above the last enabled one
  function automatic int first_gap(int first_be);
    for (int k = 0; k < 4; k++) if (first_be[k]) return k;
    return 0;
  endfunction

  function automatic int last_gap(int last_be);
    for (int k = 3; k >= 0; k--) if (last_be[k]) return 3 - k;
    return 3;
  endfunction

  // the unsupported request completion of the PCI Express Base Specification, section 2.3.1,
  // with byte count and lower address as section 2.3.1.1 gives them for a request that
  // is answered in one completion, and IDO only where IDO Completion Enable of the
  // requester's port allows it
  function automatic logic [BEAT_W-1:0] ur_beat(request_t r, int port, bit ido_enable);
    logic [BEAT_W-1:0] beat = '0;
    int count;
    int lower;
    int dwords = (r.length == 0) ? 1024 : r.length;
    if (r.mem_read && dwords == 1) begin
      int span = 0;
      int low = -1;
      int high = -1;
      for (int k = 0; k < 4; k++) begin
        if (r.first_be[k]) begin
          if (low < 0) low = k;
          high = k;
        end
      end
      span  = (low < 0) ? 1 : high - low + 1;
      count = span;
    end else if (r.mem_read) begin
      count = 4 * dwords - first_gap(r.first_be) - last_gap(r.last_be);
    end else begin
      count = 4;
    end
    lower = r.mem_read ? ((int'(r.address) & 'h7C) | first_gap(r.first_be)) : 0;
    beat[7:0] = {FMT_3DW_NODATA, TYPE_CPL};
    beat[15:8] = {1'b0, 3'(r.tc), 1'b0, 1'(r.attr >> 2) & ido_enable, 2'b00};
    beat[23:16] = {2'b00, 2'(r.attr), 4'b0000};
    beat[39:32] = 8'h00;
    beat[47:40] = 8'((port + 1) << 3);
    beat[55:48] = {CPL_UR, 1'b0, 4'(count >> 8)};
    beat[63:56] = 8'(count);
    beat[71:64] = 8'(r.requester >> 8);
    beat[79:72] = 8'(r.requester);
    beat[87:80] = 8'(r.tag);
    beat[95:88] = {1'b0, 7'(lower)};
    return beat;
  endfunction

  // a completion header leaving input p
  function automatic logic [BEAT_W-1:0] cpl_beat(int requester, int tag, int status, int dwords,
                                                 int byte_count, int lower);
    logic [BEAT_W-1:0] beat = '0;
    beat[7:0]   = {(dwords == 0) ? FMT_3DW_NODATA : FMT_3DW_DATA, TYPE_CPL};
    beat[23:16] = {6'b0, 2'(dwords >> 8)};
    beat[31:24] = 8'(dwords);
    beat[47:40] = 8'h08;
    beat[55:48] = {3'(status), 1'b0, 4'(byte_count >> 8)};
    beat[63:56] = 8'(byte_count);
    beat[71:64] = 8'(requester >> 8);
    beat[79:72] = 8'(requester);
    beat[87:80] = 8'(tag);
    beat[95:88] = {1'b0, 7'(lower)};
    return beat;
  endfunction

  typedef struct {
    request_t request;
    longint   stamp;
    longint   entered;
    longint   due;
    bit       closing;
    longint   orphan_at;
    int       count_left;
    int       lower_left;
    bit       pending;
    int       pending_dest;
  } entry_t;

  class peer_model;
    entry_t entries       [$];
    int     reserved;
    int     aged;
    int     finals;
    int     answered;
    int     dropped;
    int     orphan_finals;
    int     orphan_aged;
    int     updates;
    int     drops;
    int     cuts;
    int     ido_answers;

    function new();
      entries.delete();
      reserved      = 0;
      aged          = 0;
      finals        = 0;
      answered      = 0;
      dropped       = 0;
      orphan_finals = 0;
      orphan_aged   = 0;
      updates       = 0;
      drops         = 0;
      cuts          = 0;
      ido_answers   = 0;
    endfunction

    function int used();
      return entries.size();
    endfunction

    function int free();
      int left = ENTRIES - used() - reserved;
      return (left < 0) ? 0 : left;
    endfunction

    function bit has_key(int requester, int tag);
      foreach (entries[k]) begin
        if (entries[k].request.requester == requester && entries[k].request.tag == tag) return 1;
      end
      return 0;
    endfunction

    // an entry is orphaned from the cycle its mark takes effect
    function bit orphaned(int index, longint cycle);
      return entries[index].orphan_at >= 0 && entries[index].orphan_at <= cycle;
    endfunction

    function int find_orphan(longint cycle);
      foreach (entries[k]) if (orphaned(k, cycle)) return k;
      return -1;
    endfunction

    function int count_src(int src);
      int count = 0;
      foreach (entries[k]) if (entries[k].request.src == src) count++;
      return count;
    endfunction

    function int find(int requester, int tag);
      foreach (entries[k]) begin
        if (entries[k].request.requester == requester && entries[k].request.tag == tag) return k;
      end
      return -1;
    endfunction
  endclass

endpackage
