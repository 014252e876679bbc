package wk_ref_cfg_pkg;
  import wk_pkg::*;

  localparam int CFG_DWORDS = 1024;

  // one function of bus 0 or the block register window, with access types per bit
  class wk_reg_space;
    logic [31:0] value[CFG_DWORDS];
    logic [31:0] rw[CFG_DWORDS];
    logic [31:0] w1c[CFG_DWORDS];
    logic [31:0] known[CFG_DWORDS];
    bit present;

    function new();
      present = 1'b1;
      foreach (value[i]) begin
        value[i] = 32'h0;
        rw[i] = 32'h0;
        w1c[i] = 32'h0;
        known[i] = 32'hFFFF_FFFF;
      end
    endfunction

    function void define(int offset, logic [31:0] reset_value, logic [31:0] rw_mask,
                         logic [31:0] w1c_mask = 32'h0, logic [31:0] known_mask = 32'hFFFF_FFFF);
      value[offset/4] = reset_value;
      rw[offset/4] = rw_mask;
      w1c[offset/4] = w1c_mask;
      known[offset/4] = known_mask & ~w1c_mask;
    endfunction

    // bits of the dword that hardware changes on its own
    function void dynamic(int offset, logic [31:0] mask = 32'hFFFF_FFFF);
      known[offset/4] &= ~mask;
    endfunction

    function logic [31:0] read(int offset);
      if (!present) return 32'hFFFF_FFFF;
      return value[offset/4];
    endfunction

    function logic [31:0] known_bits(int offset);
      if (!present) return 32'hFFFF_FFFF;
      return known[offset/4];
    endfunction

    function void write(int offset, logic [3:0] be, logic [31:0] data);
      logic [31:0] lanes = {{8{be[3]}}, {8{be[2]}}, {8{be[1]}}, {8{be[0]}}};
      int index = offset / 4;
      if (!present) return;
      value[index] = (value[index] & ~(rw[index] & lanes)) | (data & rw[index] & lanes);
      value[index] &= ~(data & w1c[index] & lanes);
    endfunction
  endclass

  function automatic wk_reg_space host_bridge_space();
    wk_reg_space space = new();
    space.define('h000, {HOST_DEVICE_ID, VENDOR_ID}, 32'h0);
    space.define('h008, 32'h0600_0001, 32'h0);
    return space;
  endfunction

  function automatic wk_reg_space root_port_space(int port);
    wk_reg_space space = new();

    // type 1 header
    space.define('h000, {PORT_DEVICE_ID, VENDOR_ID}, 32'h0);
    space.define('h004, 32'h0010_0000, 32'h0000_0546);
    space.define('h008, 32'h0604_0001, 32'h0);
    space.define('h00C, 32'h0001_0000, 32'h0000_00FF);
    space.define('h018, 32'h0, 32'h00FF_FFFF);
    space.define('h020, 32'h0, 32'hFFF0_FFF0);
    space.define('h024, 32'h0001_0001, 32'hFFF0_FFF0);
    space.define('h028, 32'h0, 32'hFFFF_FFFF);
    space.define('h02C, 32'h0, 32'hFFFF_FFFF);
    space.define('h034, 32'h0000_0040, 32'h0);
    space.define('h03C, 32'h0, 32'h0043_00FF);

    // power management, msi
    space.define('h040, 32'h0003_4801, 32'h0);
    space.define('h044, 32'h0000_0008, 32'h0000_0003);
    space.define('h048, 32'h0080_6005, 32'h0001_0000);
    space.define('h04C, 32'h0, 32'hFFFF_FFFC);
    space.define('h050, 32'h0, 32'hFFFF_FFFF);
    space.define('h054, 32'h0, 32'h0000_FFFF);

    // pci express capability
    space.define('h060, 32'h0042_0010, 32'h0);
    space.define('h064, 32'h0000_8022, 32'h0);
    space.define('h068, 32'h0000_2910, 32'h0000_78FF, 32'h000F_0000);
    space.define('h06C, 32'(port) << 24 | 32'h0018_0043, 32'h0);
    space.define('h070, 32'h0001_0000, 32'h0000_00D8);
    space.dynamic('h070, 32'hFFFF_0000);
    space.define('h07C, 32'h0, 32'h0000_000F);
    space.define('h088, 32'h0, 32'h0000_0300);
    space.define('h08C, 32'h0000_000E, 32'h0);
    space.define('h090, 32'h0000_0003, 32'h0000_000F);

    // vendor-specific extended capability
    space.define('h100, 32'h0001_000B, 32'h0);
    space.define('h104, 32'h04C1_0001, 32'h0);
    space.define('h108, 32'h0, 32'h0, 32'h003F_FF3F);
    space.define('h10C, 32'h0, 32'h003F_FF3F);
    space.define('h110, 32'h002D_8B00, 32'h003F_FF00);
    space.define('h114, 32'h002D_8900, 32'h003F_FF00);
    space.define('h118, 32'h0, 32'h0);
    space.dynamic('h11C);
    space.dynamic('h120);
    for (int offset = 'h124; offset <= 'h148; offset += 4) space.dynamic(offset);
    return space;
  endfunction

  function automatic wk_reg_space block_register_space();
    wk_reg_space space = new();
    space.define('h000, 32'h574B_0001, 32'h0);
    space.define('h010, 32'h0000_017F, 32'h0000_FFFF);
    space.define('h014, 32'h0000_C350, 32'h00FF_FFFF);
    space.define('h018, 32'h0000_0040, 32'h0000_FFFF);
    space.define('h01C, 32'h0000_FFFF, 32'h0000_FFFF);
    space.define('h020, 32'h0000_0001, 32'h0000_0001);
    for (int offset = 'h024; offset <= 'h030; offset += 4) space.dynamic(offset);
    for (int offset = 'h040; offset <= 'h048; offset += 4) space.dynamic(offset);
    for (int offset = 'h060; offset <= 'h070; offset += 4) space.dynamic(offset);
    space.dynamic('h080);
    space.define('h084, 32'h0, 32'h000F_FFFF);
    for (int offset = 'h090; offset <= 'h09C; offset += 4) space.dynamic(offset);
    space.define('h0A0, 32'h0001_86A0, 32'h00FF_FFFF);
    space.dynamic('h0A4);
    space.dynamic('h0A8);
    space.dynamic('h0B0);
    return space;
  endfunction

endpackage
