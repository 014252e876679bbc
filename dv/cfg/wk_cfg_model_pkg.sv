package wk_cfg_model_pkg;

  localparam int NUM_RP = 8;
  localparam int CFG_DWORDS = 1024;
  localparam int BLK_DWORDS = 64;
  localparam int NUM_COUNTERS = 6;
  localparam int NUM_BLK_COUNTERS = 15;
  localparam int BLK_COUNTER_OFFSETS[NUM_BLK_COUNTERS] = '{
      'h024,
      'h028,
      'h02C,
      'h044,
      'h060,
      'h064,
      'h068,
      'h06C,
      'h070,
      'h090,
      'h094,
      'h098,
      'h09C,
      'h0A4,
      'h0B0
  };

  // access types of the specification
  typedef enum {
    ACC_RO,
    ACC_RW,
    ACC_SPECIAL
  } access_e;

  typedef struct {
    bit [31:0] reset;
    bit [31:0] rw;
    bit [31:0] fixed;
    access_e   kind;
  } reg_t;

  // state seen at the ports of the unit, driven by the testbench
  typedef struct {
    bit        link_up;
    bit [1:0]  rate;
    bit [1:0]  width;
    bit        dl_active;
    bit [23:0] err_status;
    bit [4:0]  log_first;
    bit        log_has_header;
    bit        log_valid;
    bit [31:0] log_header[4];
    bit [31:0] count[NUM_COUNTERS];
    bit        contained;
    bit        seq_active;
    bit [2:0]  step;
    bit [4:0]  reason;
    bit [3:0]  forced;
    bit        incomplete;
  } port_state_t;

  function automatic bit [31:0] lanes(bit [3:0] be);
    return {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
  endfunction

  localparam longint COUNT_LIMIT = 64'h1_0000_0000;

  function automatic bit [31:0] saturate(longint value);
    if (value >= COUNT_LIMIT) return 32'hFFFF_FFFF;
    return value[31:0];
  endfunction

  class cfg_model;
    reg_t          port_table [CFG_DWORDS];
    reg_t          blk_table  [BLK_DWORDS];
    bit     [31:0] port_image [    NUM_RP] [CFG_DWORDS];
    bit     [31:0] blk_image  [BLK_DWORDS];
    bit     [ 3:0] devsta     [    NUM_RP];
    bit     [31:0] int_status;

    // block counters by dword, kept as wide values and saturated on read
    longint        blk_count  [BLK_DWORDS];

    function new();
      build_tables();
      reset();
    endfunction

    function automatic void set_port(int offset, bit [31:0] reset_value, bit [31:0] rw,
                                     bit [31:0] fixed, access_e kind = ACC_RW);
      port_table[offset/4] = '{reset: reset_value, rw: rw, fixed: fixed, kind: kind};
    endfunction

    function automatic void set_blk(int offset, bit [31:0] reset_value, bit [31:0] rw,
                                    bit [31:0] fixed, access_e kind = ACC_RW);
      blk_table[offset/4] = '{reset: reset_value, rw: rw, fixed: fixed, kind: kind};
    endfunction

    // tables of the interface specification, configuration space section
    function automatic void build_tables();
      foreach (port_table[i]) port_table[i] = '{reset: 0, rw: 0, fixed: 0, kind: ACC_RO};
      foreach (blk_table[i]) blk_table[i] = '{reset: 0, rw: 0, fixed: 0, kind: ACC_RO};

      set_port('h000, 0, 0, 32'h5741_1234, ACC_RO);
      set_port('h004, 0, 32'h0000_0546, 32'h0010_0000);
      set_port('h008, 0, 0, 32'h0604_0001, ACC_RO);
      set_port('h00C, 0, 32'h0000_00FF, 32'h0001_0000);
      set_port('h018, 0, 32'h00FF_FFFF, 0);
      set_port('h020, 0, 32'hFFF0_FFF0, 0);
      set_port('h024, 0, 32'hFFF0_FFF0, 32'h0001_0001);
      set_port('h028, 0, 32'hFFFF_FFFF, 0);
      set_port('h02C, 0, 32'hFFFF_FFFF, 0);
      set_port('h034, 0, 0, 32'h0000_0040, ACC_RO);
      set_port('h03C, 0, 32'h0043_00FF, 0);
      set_port('h040, 0, 0, 32'h0003_4801, ACC_RO);
      set_port('h044, 0, 32'h0000_0003, 32'h0000_0008, ACC_SPECIAL);
      set_port('h048, 0, 32'h0001_0000, 32'h0080_6005);
      set_port('h04C, 0, 32'hFFFF_FFFC, 0);
      set_port('h050, 0, 32'hFFFF_FFFF, 0);
      set_port('h054, 0, 32'h0000_FFFF, 0);
      set_port('h060, 0, 0, 32'h0042_0010, ACC_RO);
      set_port('h064, 0, 0, 32'h0000_8022, ACC_RO);
      set_port('h068, 32'h0000_2810, 32'h0000_78FF, 32'h0000_0100, ACC_SPECIAL);
      set_port('h06C, 0, 0, 32'h0018_0043, ACC_SPECIAL);
      set_port('h070, 0, 32'h0000_00D8, 0, ACC_SPECIAL);
      set_port('h07C, 0, 32'h0000_000F, 0);
      set_port('h088, 0, 32'h0000_0300, 0);
      set_port('h08C, 0, 0, 32'h0000_000E, ACC_RO);
      set_port('h090, 32'h0000_0003, 32'h0000_000F, 0);
      set_port('h100, 0, 0, 32'h0001_000B, ACC_RO);
      set_port('h104, 0, 0, 32'h04C1_0001, ACC_RO);
      set_port('h108, 0, 0, 0, ACC_SPECIAL);
      set_port('h10C, 0, 32'h003F_FF3F, 0);
      set_port('h110, 32'h002D_8B00, 32'h003F_FF00, 0);
      set_port('h114, 32'h002D_8900, 32'h003F_FF00, 0);
      for (int offset = 'h118; offset <= 'h148; offset += 4) set_port(offset, 0, 0, 0, ACC_SPECIAL);

      // block registers
      set_blk('h000, 0, 0, 32'h574B_0001, ACC_RO);
      set_blk('h010, 32'h0000_017F, 32'h0000_FFFF, 0);
      set_blk('h014, 32'h0000_C350, 32'h00FF_FFFF, 0);
      set_blk('h018, 32'h0000_0040, 32'h0000_FFFF, 0);
      set_blk('h01C, 32'h0000_FFFF, 32'h0000_FFFF, 0);
      set_blk('h020, 32'h0000_0001, 32'h0000_0001, 0);
      set_blk('h084, 0, 32'h000F_FFFF, 0);
      set_blk('h0A0, 32'h0001_86A0, 32'h00FF_FFFF, 0);
      foreach (BLK_COUNTER_OFFSETS[i]) set_blk(BLK_COUNTER_OFFSETS[i], 0, 0, 0, ACC_SPECIAL);
      set_blk('h030, 0, 0, 0, ACC_SPECIAL);
      set_blk('h040, 0, 0, 0, ACC_SPECIAL);
      set_blk('h048, 0, 0, 0, ACC_SPECIAL);
      set_blk('h080, 0, 0, 0, ACC_SPECIAL);
    endfunction

    function automatic void reset();
      for (int p = 0; p < NUM_RP; p++) begin
        foreach (port_table[i]) port_image[p][i] = port_table[i].reset;
        devsta[p] = 0;
      end
      foreach (blk_table[i]) blk_image[i] = blk_table[i].reset;
      foreach (blk_count[i]) blk_count[i] = 0;
      int_status = 0;
    endfunction

    function automatic bit is_blk_counter(int dword);
      foreach (BLK_COUNTER_OFFSETS[i]) if (BLK_COUNTER_OFFSETS[i] / 4 == dword) return 1;
      return 0;
    endfunction

    function automatic bit link_disable(int port, port_state_t state);
      return state.contained || port_image[port]['h070/4][4] || port_image[port]['h03C/4][22];
    endfunction

    // root port read, with the state the testbench drives
    function automatic bit [31:0] port_read(int port, int dword, port_state_t state);
      reg_t entry = port_table[dword];
      bit [31:0] value = entry.fixed | (port_image[port][dword] & entry.rw);
      case (dword * 4)
        'h044: value = 32'h0000_0008 | port_image[port][dword][1:0];
        'h068:
        value = 32'h0000_0100 | (port_image[port][dword] & 32'h0000_78FF) | (32'(devsta[port]) << 16);
        'h06C: value = (32'(port) << 24) | 32'h0018_0043;
        'h070: begin
          bit [3:0] speed = 1;
          bit [5:0] width = 0;
          if (state.link_up) begin
            speed = (state.rate == 2) ? 3 : (state.rate == 1) ? 2 : 1;
            width = (state.width == 2) ? 4 : (state.width == 1) ? 2 : 1;
          end
          value = port_image[port][dword] & 32'h0000_00D8;
          value[19:16] = speed;
          value[25:20] = width;
          value[27] = !state.link_up && !link_disable(port, state);
          value[29] = state.dl_active;
        end
        'h108: value = 32'(state.err_status) & 32'h003F_FF3F;
        'h118: value = 0;
        'h11C: begin
          value = 0;
          value[0] = state.contained;
          value[1] = state.seq_active;
          value[6:4] = state.step;
          value[12:8] = state.reason;
          value[16] = link_disable(port, state);
          value[23:20] = state.forced;
          value[24] = state.incomplete;
        end
        'h120: value = {state.log_valid, 22'd0, state.log_has_header, 3'd0, state.log_first};
        'h124, 'h128, 'h12C, 'h130: value = state.log_header[dword-'h124/4];
        'h134, 'h138, 'h13C, 'h140, 'h144, 'h148: value = state.count[dword-'h134/4];
        default: ;
      endcase
      return value;
    endfunction

    // root port write of the stored fields, strobes are checked by the testbench
    function automatic void port_write(int port, int dword, bit [31:0] data, bit [3:0] be);
      reg_t entry = port_table[dword];
      bit [31:0] mask = lanes(be) & entry.rw;
      bit [31:0] old = port_image[port][dword];
      case (dword * 4)
        'h044: begin
          if (be[0] && (data[1:0] == 0 || data[1:0] == 3)) port_image[port][dword][1:0] = data[1:0];
        end
        'h068: begin
          bit [31:0] image = (old & ~mask) | (data & mask);
          if (image[7:5] > 2) image[7:5] = 2;
          port_image[port][dword] = image;
          devsta[port] &= ~(data[19:16] &{4{be[2]}});
        end
        default: port_image[port][dword] = (old & ~mask) | (data & mask);
      endcase
    endfunction

    function automatic void devsta_set(int port, bit [3:0] bits);
      devsta[port] |= bits;
    endfunction

    // block registers, with the scrubber logs the testbench drives
    function automatic bit [31:0] blk_read(int dword, bit [31:0] ecc_last, bit [7:0] upset_status,
                                           bit [31:0] upset_last);
      reg_t entry = blk_table[dword];
      bit [31:0] value = entry.fixed | (blk_image[dword] & entry.rw);
      if (is_blk_counter(dword)) value = saturate(blk_count[dword]);
      case (dword * 4)
        'h030:   value = ecc_last;
        'h040:   value = 32'(upset_status);
        'h048:   value = upset_last;
        'h080:   value = int_status;
        default: ;
      endcase
      return value;
    endfunction

    function automatic void blk_write(int dword, bit [31:0] data, bit [3:0] be);
      bit [31:0] mask = lanes(be) & blk_table[dword].rw;
      blk_image[dword] = (blk_image[dword] & ~mask) | (data & mask);
      if (is_blk_counter(dword) && be != 0) blk_count[dword] = 0;
      if (dword * 4 == 'h080) int_status &= ~(data & lanes(be));
    endfunction

    function automatic void blk_add(int offset, longint amount);
      blk_count[offset/4] += amount;
      if (blk_count[offset/4] >= COUNT_LIMIT) blk_count[offset/4] = COUNT_LIMIT;
    endfunction

    function automatic bit irq();
      return (int_status & blk_image['h084/4] & 32'h000F_FFFF) != 0;
    endfunction
  endclass

endpackage
