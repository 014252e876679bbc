package wk_tb_pkg;
  import wk_pkg::*;

  typedef byte unsigned bytes_t[$];

  // simulation state shared by the bench models
  longint unsigned cycle;
  event tick;
  int errors;
  int verbose;
  longint unsigned watchdog;

  // block reset request, and block outputs that tests look at
  bit reset_request;

  // the link partners and endpoints stay out of a block reset while set
  bit partners_kept;
  logic [NUM_ROOT_PORTS-1:0] link_disable_seen;
  logic [3:0] intx_seen;
  logic irq_seen;

  // AXI manager outputs seen active after rst_n rose and before initialization could have ended
  int init_windows;
  int init_axi_active;
  string init_axi_first;

  // storage upsets: every ram and tmr register of the block registers itself as a site, and a
  // test flips one stored bit of one site at the next falling clock edge
  typedef enum int {
    SITE_RAM,
    SITE_TMR
  } site_kind_e;

  string upset_site_path[$];
  site_kind_e upset_site_kind[$];
  int upset_site_words[$];
  int upset_site_width[$];
  int upset_target;
  int upset_word;
  int upset_bit;
  int upset_copy;
  int upset_hits;
  event upset_kick;

  function automatic int add_upset_site(string path, site_kind_e kind, int words, int width);
    upset_site_path.push_back(path);
    upset_site_kind.push_back(kind);
    upset_site_words.push_back(words);
    upset_site_width.push_back(width);
    return upset_site_path.size() - 1;
  endfunction

  task automatic upset(int site, int word, int bit_index, int copy = 0);
    upset_target = site;
    upset_word = word;
    upset_bit = bit_index;
    upset_copy = copy;
    upset_hits = 0;
    ->upset_kick;
    wait (upset_hits != 0);
  endtask

  // sites whose path contains every one of the given words
  function automatic void find_sites(site_kind_e kind, string words[$], ref int sites[$]);
    sites.delete();
    foreach (upset_site_path[i]) begin
      bit all = upset_site_kind[i] == kind;
      foreach (words[w]) begin
        bit found = 1'b0;
        string path = upset_site_path[i];
        for (int k = 0; k + words[w].len() <= path.len(); k++)
        if (path.substr(k, k + words[w].len() - 1) == words[w]) found = 1'b1;
        if (!found) all = 1'b0;
      end
      if (all) sites.push_back(i);
    end
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(tick);
  endtask

  // stop early once the log has stopped being useful
  localparam int ERROR_LIMIT = 100;

  function automatic void error(string msg);
    errors++;
    $display("ERROR %0d: %s", cycle, msg);
    if (errors >= ERROR_LIMIT) $fatal(1, "TEST FAILED after %0d errors", errors);
  endfunction

  function automatic void note(string msg);
    if (verbose > 0) $display("%0d: %s", cycle, msg);
  endfunction

  // crcs
  function automatic logic [31:0] crc32(const ref bytes_t bytes, input int first, input int count);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = first; i < first + count; i++) begin
      crc ^= {24'h0, bytes[i]};
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  // dllp crc: reflected polynomial D008h from all ones, sent inverted
  function automatic logic [15:0] crc16(const ref bytes_t bytes, input int count);
    logic [15:0] crc = 16'hFFFF;
    for (int i = 0; i < count; i++) begin
      crc ^= {8'h0, bytes[i]};
      for (int k = 0; k < 8; k++) crc = crc[0] ? (crc >> 1) ^ 16'hD008 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic logic [31:0] get_le32(const ref bytes_t bytes, input int first);
    return {bytes[first+3], bytes[first+2], bytes[first+1], bytes[first]};
  endfunction

  function automatic string hex_bytes(const ref bytes_t bytes, input int count);
    string text = "";
    for (int i = 0; i < count && i < bytes.size(); i++) text = {text, $sformatf("%02x", bytes[i])};
    return text;
  endfunction

  // ordering classes of a tlp
  typedef enum int {
    KIND_MWR,
    KIND_MRD,
    KIND_CPL,
    KIND_CFG_RD,
    KIND_CFG_WR,
    KIND_MSG,
    KIND_IO,
    KIND_OTHER
  } kind_e;

  class wk_tlp;
    byte unsigned b[$];
    longint unsigned seen;

    // cycle its last receive beat was presented to the block, 0 before that
    longint unsigned rx_done;
    int port;
    int serial;

    function int hdr_bytes();
      return b[0][5] ? 16 : 12;
    endfunction

    function logic [2:0] fmt();
      return b[0][7:5];
    endfunction

    function logic [4:0] typ();
      return b[0][4:0];
    endfunction

    function bit has_data();
      return b[0][6];
    endfunction

    function int length_dw();
      int len = int'({b[2][1:0], b[3]});
      return len == 0 ? 1024 : len;
    endfunction

    function int payload_bytes();
      return has_data() ? 4 * length_dw() : 0;
    endfunction

    function byte unsigned data(int index);
      return b[hdr_bytes()+index];
    endfunction

    function bit td();
      return b[2][7];
    endfunction

    function bit ep();
      return b[2][6];
    endfunction

    function bit ro();
      return b[2][5];
    endfunction

    function bit ido();
      return b[1][2];
    endfunction

    function logic [2:0] tc();
      return b[1][6:4];
    endfunction

    function logic [15:0] req_id();
      return {b[4], b[5]};
    endfunction

    function logic [7:0] tag();
      return b[6];
    endfunction

    function logic [3:0] first_be();
      return b[7][3:0];
    endfunction

    function logic [3:0] last_be();
      return b[7][7:4];
    endfunction

    function logic [63:0] address();
      if (b[0][5]) return {b[8], b[9], b[10], b[11], b[12], b[13], b[14], b[15][7:2], 2'b00};
      return {32'h0, b[8], b[9], b[10], b[11][7:2], 2'b00};
    endfunction

    function logic [15:0] cpl_id();
      return {b[4], b[5]};
    endfunction

    function logic [2:0] status();
      return b[6][7:5];
    endfunction

    function int byte_count();
      int count = int'({b[6][3:0], b[7]});
      return count == 0 ? 4096 : count;
    endfunction

    function logic [15:0] cpl_req_id();
      return {b[8], b[9]};
    endfunction

    function logic [7:0] cpl_tag();
      return b[10];
    endfunction

    function logic [6:0] lower_addr();
      return b[11][6:0];
    endfunction

    function logic [7:0] cfg_bus();
      return b[8];
    endfunction

    function logic [4:0] cfg_dev();
      return b[9][7:3];
    endfunction

    function logic [2:0] cfg_fn();
      return b[9][2:0];
    endfunction

    function int cfg_offset();
      return int'({b[10][3:0], b[11][7:2], 2'b00});
    endfunction

    function logic [7:0] msg_code();
      return b[7];
    endfunction

    function logic [15:0] dest_id();
      return {b[8], b[9]};
    endfunction

    function kind_e kind();
      logic [4:0] t = typ();
      if (fmt() == FMT_PREFIX) return KIND_OTHER;
      if (t == TYPE_MEM) return has_data() ? KIND_MWR : KIND_MRD;
      if (t == TYPE_CPL || t == TYPE_CPL_LOCKED) return KIND_CPL;
      if (t == TYPE_CFG0 || t == TYPE_CFG1) return has_data() ? KIND_CFG_WR : KIND_CFG_RD;
      if (t[4:3] == TYPE_MSG_HI) return KIND_MSG;
      if (t == TYPE_IO) return KIND_IO;
      return KIND_OTHER;
    endfunction

    function wk_class_e cls();
      kind_e k = kind();
      if (k == KIND_MWR || k == KIND_MSG) return CLS_P;
      if (k == KIND_CPL || typ() == TYPE_CPL_LOCKED) return CLS_CPL;
      return CLS_NP;
    endfunction

    // header and data credits this tlp takes
    function int data_credits();
      return (payload_bytes() + 15) / 16;
    endfunction

    // the bytes of the payload that a memory request or completion covers
    function int first_byte_offset();
      logic [3:0] be = first_be();
      for (int i = 0; i < 4; i++) if (be[i]) return i;
      return 0;
    endfunction

    function int request_bytes();
      int first, last;
      logic [3:0] fbe = first_be(), lbe = last_be();
      if (length_dw() == 1) begin
        if (fbe == 0) return 0;
        first = first_byte_offset();
        last  = 3;
        while (!fbe[last]) last--;
        return last - first + 1;
      end
      first = first_byte_offset();
      last  = 3;
      while (last > 0 && !lbe[last]) last--;
      return 4 * (length_dw() - 1) + last + 1 - first;
    endfunction

    // a completion that ends its request
    function bit final_completion();
      int valid = payload_bytes() - (int'(lower_addr()) & 3);
      return status() != CPL_SC || valid >= byte_count();
    endfunction

    function wk_tlp copy();
      wk_tlp other = new();
      other.b = b;
      other.seen = seen;
      other.port = port;
      other.serial = serial;
      return other;
    endfunction

    function string sprint();
      kind_e k = kind();
      case (k)
        KIND_MWR, KIND_MRD:
        return $sformatf(
            "%s addr %h len %0d be %h/%h req %h tag %h ro %0d ido %0d ep %0d",
            k == KIND_MWR ? "MWr" : "MRd",
            address(),
            length_dw(),
            first_be(),
            last_be(),
            req_id(),
            tag(),
            ro(),
            ido(),
            ep()
        );
        KIND_CPL:
        return $sformatf(
            "Cpl%s cpl %h st %0d bc %0d req %h tag %h la %h len %0d ro %0d ido %0d",
            has_data() ? "D" : "",
            cpl_id(),
            status(),
            byte_count(),
            cpl_req_id(),
            cpl_tag(),
            lower_addr(),
            has_data() ? length_dw() : 0,
            ro(),
            ido()
        );
        KIND_CFG_RD, KIND_CFG_WR:
        return $sformatf(
            "Cfg%0d%s %0d:%0d.%0d off %h be %h req %h tag %h",
            typ() == TYPE_CFG1,
            k == KIND_CFG_WR ? "Wr" : "Rd",
            cfg_bus(),
            cfg_dev(),
            cfg_fn(),
            cfg_offset(),
            first_be(),
            req_id(),
            tag()
        );
        KIND_MSG: return $sformatf("Msg code %h route %0d req %h", msg_code(), typ() & 7, req_id());
        default: return $sformatf("TLP fmt %0d type %h", fmt(), typ());
      endcase
    endfunction
  endclass

  // header dword 0 and the requester fields
  function automatic wk_tlp new_header(logic [2:0] fmt, logic [4:0] typ, int length_dw, bit ro,
                                       bit ido, logic [15:0] id, logic [7:0] tag);
    wk_tlp tlp = new();
    int words = fmt[0] ? 16 : 12;
    for (int i = 0; i < words; i++) tlp.b.push_back(8'h00);
    tlp.b[0] = {fmt, typ};
    tlp.b[1] = {5'b0, ido, 2'b0};
    tlp.b[2] = {2'b0, ro, 3'b0, 2'(length_dw >> 8)};
    tlp.b[3] = 8'(length_dw);
    tlp.b[4] = id[15:8];
    tlp.b[5] = id[7:0];
    tlp.b[6] = tag;
    return tlp;
  endfunction

  function automatic void set_address(wk_tlp tlp, logic [63:0] addr);
    if (tlp.b[0][5]) begin
      for (int i = 0; i < 8; i++) tlp.b[8+i] = addr[63-8*i-:8];
      tlp.b[15][1:0] = 2'b00;
    end else begin
      for (int i = 0; i < 4; i++) tlp.b[8+i] = addr[31-8*i-:8];
      tlp.b[11][1:0] = 2'b00;
    end
  endfunction

  function automatic void set_poisoned(wk_tlp tlp, bit poisoned);
    tlp.b[2][6] = poisoned;
  endfunction

  // byte enables and dword count of the bytes [addr, addr + count)
  function automatic void byte_span(logic [63:0] addr, int count, output int dwords,
                                    output logic [3:0] first_be, output logic [3:0] last_be);
    longint unsigned first_dw = addr >> 2;
    longint unsigned last_dw;
    if (count == 0) begin
      dwords   = 1;
      first_be = 4'h0;
      last_be  = 4'h0;
      return;
    end
    last_dw  = (addr + longint'(count) - 1) >> 2;
    dwords   = int'(last_dw - first_dw + 1);
    first_be = 4'hF << addr[1:0];
    last_be  = 4'hF >> (3 - ((addr + longint'(count) - 1) & 3));
    if (dwords == 1) begin
      first_be = first_be & last_be;
      last_be  = 4'h0;
    end
  endfunction

  function automatic wk_tlp mem_write(logic [63:0] addr, const ref bytes_t payload,
                                      input logic [15:0] id, input logic [7:0] tag, input bit ro,
                                      input bit ido);
    int dwords;
    logic [3:0] first_be, last_be;
    wk_tlp tlp;
    int lead = int'(addr[1:0]);
    byte_span(addr, payload.size(), dwords, first_be, last_be);
    tlp = new_header(addr[63:32] != 0 ? FMT_4DW_DATA : FMT_3DW_DATA, TYPE_MEM, dwords, ro, ido, id,
                     tag);
    tlp.b[7] = {last_be, first_be};
    set_address(tlp, addr);
    for (int i = 0; i < 4 * dwords; i++) begin
      int index = i - lead;
      tlp.b.push_back((index >= 0 && index < payload.size()) ? payload[index] : 8'h00);
    end
    return tlp;
  endfunction

  function automatic wk_tlp mem_read(logic [63:0] addr, int count, logic [15:0] id, logic [7:0] tag,
                                     bit ro, bit ido);
    int dwords;
    logic [3:0] first_be, last_be;
    wk_tlp tlp;
    byte_span(addr, count, dwords, first_be, last_be);
    tlp = new_header(addr[63:32] != 0 ? FMT_4DW_NODATA : FMT_3DW_NODATA, TYPE_MEM, dwords, ro, ido,
                     id, tag);
    tlp.b[7] = {last_be, first_be};
    set_address(tlp, addr);
    return tlp;
  endfunction

  // payload holds whole dwords, starting at the dword of lower_addr
  function automatic wk_tlp completion(logic [15:0] completer, logic [2:0] status, int byte_count,
                                       logic [15:0] requester, logic [7:0] tag,
                                       logic [6:0] lower_addr, const ref bytes_t payload,
                                       input bit ro, input bit ido);
    int dwords = payload.size() / 4;
    wk_tlp tlp = new_header(
        dwords > 0 ? FMT_3DW_DATA : FMT_3DW_NODATA, TYPE_CPL, dwords, ro, ido, completer, 8'h00
    );
    tlp.b[6]  = {status, 1'b0, 4'(byte_count >> 8)};
    tlp.b[7]  = 8'(byte_count);
    tlp.b[8]  = requester[15:8];
    tlp.b[9]  = requester[7:0];
    tlp.b[10] = tag;
    tlp.b[11] = {1'b0, lower_addr};
    foreach (payload[i]) tlp.b.push_back(payload[i]);
    return tlp;
  endfunction

  function automatic wk_tlp cfg_request(bit type1, bit write, logic [7:0] bus, logic [4:0] dev,
                                        logic [2:0] fn, int offset, logic [3:0] be,
                                        logic [31:0] value, logic [15:0] id, logic [7:0] tag);
    wk_tlp tlp = new_header(
        write ? FMT_3DW_DATA : FMT_3DW_NODATA, type1 ? TYPE_CFG1 : TYPE_CFG0, 1, 1'b0, 1'b0, id, tag
    );
    tlp.b[7]  = {4'h0, be};
    tlp.b[8]  = bus;
    tlp.b[9]  = {dev, fn};
    tlp.b[10] = {4'h0, 4'(offset >> 8)};
    tlp.b[11] = {6'(offset >> 2), 2'b00};
    if (write) for (int i = 0; i < 4; i++) tlp.b.push_back(value[8*i+:8]);
    return tlp;
  endfunction

  function automatic wk_tlp message(logic [7:0] code, logic [2:0] route, logic [15:0] id,
                                    logic [15:0] dest);
    wk_tlp tlp = new_header(FMT_4DW_NODATA, {TYPE_MSG_HI, route}, 0, 1'b0, 1'b0, id, 8'h00);
    tlp.b[3] = 8'h00;
    tlp.b[7] = code;
    tlp.b[8] = dest[15:8];
    tlp.b[9] = dest[7:0];
    return tlp;
  endfunction

  // end of the next completion piece that starts at byte addr under the completion cutting rule
  function automatic longint unsigned cpl_piece_end(longint unsigned addr, longint unsigned last,
                                                    int mps, int rcb);
    longint unsigned start_dw = addr & ~longint'(3);
    if (last - start_dw <= longint'(mps)) return last;
    return ((start_dw + longint'(mps)) / longint'(rcb)) * longint'(rcb);
  endfunction

  function automatic int mps_bytes(wk_mps_e mps);
    return 128 << int'(mps);
  endfunction

  // contents of memory that nobody has written, so readers can predict it
  function automatic byte unsigned fill_pattern(int owner, longint unsigned addr);
    return 8'(addr ^ (addr >> 8) ^ (addr >> 16) ^ (owner * 37) ^ 8'h5A);
  endfunction

  // link packets
  function automatic bytes_t tlp_packet(logic [11:0] seq, const ref bytes_t tlp_bytes,
                                        input bit bad_lcrc, input bit nullified);
    bytes_t packet;
    logic [31:0] lcrc;
    packet.push_back({4'h0, seq[11:8]});
    packet.push_back(seq[7:0]);
    foreach (tlp_bytes[i]) packet.push_back(tlp_bytes[i]);
    lcrc = crc32(packet, 0, packet.size());
    if (nullified) lcrc = ~lcrc;
    if (bad_lcrc) lcrc ^= 32'h0000_0100;
    for (int i = 0; i < 4; i++) packet.push_back(lcrc[8*i+:8]);
    return packet;
  endfunction

  // dllp types as cocotbext-pcie's DllpType numbers them
  localparam logic [7:0] DLLP_ACK = 8'h00;
  localparam logic [7:0] DLLP_NAK = 8'h10;
  localparam logic [7:0] DLLP_INIT_FC1 = 8'h40;
  localparam logic [7:0] DLLP_INIT_FC2 = 8'hC0;
  localparam logic [7:0] DLLP_UPDATE_FC = 8'h80;

  function automatic bytes_t dllp_packet(logic [31:0] dllp_word, bit bad_crc);
    bytes_t packet;
    logic [15:0] crc;
    for (int i = 0; i < 4; i++) packet.push_back(dllp_word[31-8*i-:8]);
    crc = crc16(packet, 4);
    if (bad_crc) crc ^= 16'h0001;
    packet.push_back(crc[7:0]);
    packet.push_back(crc[15:8]);
    return packet;
  endfunction

  function automatic logic [31:0] dllp_acknak(bit nak, logic [11:0] seq);
    return {nak ? DLLP_NAK : DLLP_ACK, 12'h000, seq};
  endfunction

  // fc dllp, class 0 posted, 1 non-posted, 2 completion
  function automatic logic [31:0] dllp_fc(logic [7:0] base, int cls, logic [7:0] hdr,
                                          logic [11:0] data);
    return {base | 8'(cls << 4), 2'b00, hdr, 2'b00, data};
  endfunction

  // axi transactions as the cpu model issues them and the memory model sees them
  class wk_axi_txn;
    bit write;
    int id;
    logic [63:0] addr;
    int len;
    int size;
    logic [1:0] burst;
    logic [127:0] data[$];
    logic [15:0] strb[$];
    logic [1:0] resp[$];
    longint unsigned beat_cycle[$];
    longint unsigned t_issue;
    longint unsigned t_addr;
    longint unsigned t_data;
    longint unsigned t_resp;
    bit addr_done;
    bit data_done;
    bit done;
    int responses;
    int serial;
    int port;
    int tag;

    function int beats();
      return len + 1;
    endfunction

    // address of beat n under the axi burst rules
    function logic [63:0] beat_addr(int n);
      longint unsigned bytes = 64'd1 << size;
      longint unsigned aligned = addr & ~(bytes - 1);
      longint unsigned container = bytes * (64'(len) + 1);
      longint unsigned wrap_base = addr & ~(container - 1);
      if (burst == 2'd0) return addr;
      if (burst == 2'd2) return wrap_base + ((addr - wrap_base + longint'(n) * bytes) % container);
      if (n == 0) return addr;
      return aligned + longint'(n) * bytes;
    endfunction

    function string sprint();
      return $sformatf(
          "%s id %0d addr %h len %0d size %0d burst %0d",
          write ? "AW" : "AR",
          id,
          addr,
          len,
          size,
          burst
      );
    endfunction
  endclass

  // cpu transactions in the order of their address handshakes, for the reference model
  wk_axi_txn cpu_log[$];

  // manager-side transactions of the memory model, for the reference model
  wk_axi_txn mem_write_log[$];
  wk_axi_txn mem_read_log[$];

  // link partner events for the reference model
  typedef enum int {
    EV_INGRESS,
    EV_EGRESS,
    EV_LINK_DOWN,
    EV_LINK_UP,
    EV_INGRESS_LOST,
    EV_EGRESS_CUT
  } link_event_e;

  class wk_link_event;
    link_event_e kind;
    int port;
    wk_tlp tlp;
    longint unsigned seen;
  endclass

  wk_link_event link_log[$];

  function automatic void log_link(link_event_e kind, int port, wk_tlp tlp);
    wk_link_event event_item = new();
    event_item.kind = kind;
    event_item.port = port;
    event_item.tlp  = tlp;
    event_item.seen = cycle;
    link_log.push_back(event_item);
  endfunction

endpackage
