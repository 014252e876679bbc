module wk_cfg_port
  import wk_pkg::*;
  import wk_reg_pkg::*;
#(
    parameter int PORT = 0
) (
    input logic clk,
    input logic rst_n,

    // access to this function, valid for one cycle
    input  logic        access,
    input  logic        write,
    input  logic [ 9:0] dword,
    input  logic [31:0] wdata,
    input  logic [ 3:0] be,
    output logic [31:0] rdata,

    wk_port_cfg_if.cfg port,

    // error controls to the containment unit
    output logic [          NUM_ERR-1:0] err_mask,
    output logic [          NUM_ERR-1:0] err_severity,
    output logic [          NUM_ERR-1:0] err_contain_en,
    output logic [         DEVSTA_W-1:0] report_en,
    output logic [        NUM_KINDS-1:0] root_en,
    output logic                         hot_reset,
    output logic [          NUM_ERR-1:0] err_status_clear,
    output logic                         hdr_log_clear,
    output logic                         release_port,
    output logic                         trigger,
    output logic [NUM_DISCARD_KINDS-1:0] count_clear,

    // error and containment state of this port
    input logic             [          NUM_ERR-1:0]              err_status,
    input logic             [         REASON_W-1:0]              log_first,
    input logic                                                  log_has_header,
    input logic                                                  log_valid,
    input logic             [   HDR_LOG_DWORDS-1:0][       31:0] log_header,
    input logic             [NUM_DISCARD_KINDS-1:0][COUNT_W-1:0] count,
    input logic                                                  contained,
    input logic                                                  seq_active,
    input wk_contain_step_e                                      step,
    input logic             [         REASON_W-1:0]              reason,
    input logic             [  NUM_BOUND_STEPS-1:0]              forced,
    input logic                                                  incomplete,
    input logic             [         DEVSTA_W-1:0]              devsta_set,

    // msi capability
    output logic        msi_enabled,
    output logic [63:2] msi_addr,
    output logic [15:0] msi_data
);

  // dword offsets
  localparam logic [9:0] DW_ID = 10'h000;
  localparam logic [9:0] DW_COMMAND = 10'h001;
  localparam logic [9:0] DW_CLASS = 10'h002;
  localparam logic [9:0] DW_HEADER = 10'h003;
  localparam logic [9:0] DW_BUS = 10'h006;
  localparam logic [9:0] DW_MEM = 10'h008;
  localparam logic [9:0] DW_PREF = 10'h009;
  localparam logic [9:0] DW_PREF_BASE_UPPER = 10'h00A;
  localparam logic [9:0] DW_PREF_LIMIT_UPPER = 10'h00B;
  localparam logic [9:0] DW_CAP_PTR = 10'h00D;
  localparam logic [9:0] DW_INTERRUPT = 10'h00F;
  localparam logic [9:0] DW_PM_CAP = 10'h010;
  localparam logic [9:0] DW_PMCSR = 10'h011;
  localparam logic [9:0] DW_MSI_CAP = 10'h012;
  localparam logic [9:0] DW_MSI_ADDR = 10'h013;
  localparam logic [9:0] DW_MSI_ADDR_UPPER = 10'h014;
  localparam logic [9:0] DW_MSI_DATA = 10'h015;
  localparam logic [9:0] DW_PCIE_CAP = 10'h018;
  localparam logic [9:0] DW_DEVCAP = 10'h019;
  localparam logic [9:0] DW_DEVCTL = 10'h01A;
  localparam logic [9:0] DW_LNKCAP = 10'h01B;
  localparam logic [9:0] DW_LNKCTL = 10'h01C;
  localparam logic [9:0] DW_RTCTL = 10'h01F;
  localparam logic [9:0] DW_DEVCTL2 = 10'h022;
  localparam logic [9:0] DW_LNKCAP2 = 10'h023;
  localparam logic [9:0] DW_LNKCTL2 = 10'h024;
  localparam logic [9:0] DW_VSEC_HEADER = 10'h040;
  localparam logic [9:0] DW_VSEC_ID = 10'h041;
  localparam logic [9:0] DW_ERR_STATUS = 10'h042;
  localparam logic [9:0] DW_ERR_MASK = 10'h043;
  localparam logic [9:0] DW_ERR_SEVERITY = 10'h044;
  localparam logic [9:0] DW_CONTAIN_ENABLE = 10'h045;
  localparam logic [9:0] DW_CONTAIN_CONTROL = 10'h046;
  localparam logic [9:0] DW_CONTAIN_STATUS = 10'h047;
  localparam logic [9:0] DW_HDR_LOG_STATUS = 10'h048;
  localparam logic [9:0] DW_HDR_LOG = 10'h049;
  localparam logic [9:0] DW_DISCARD = 10'h04D;

  // writable bits of each dword
  localparam logic [31:0] COMMAND_RW = 32'h0000_0546;
  localparam logic [31:0] HEADER_RW = 32'h0000_00FF;
  localparam logic [31:0] BUS_RW = 32'h00FF_FFFF;
  localparam logic [31:0] WINDOW_RW = 32'hFFF0_FFF0;
  localparam logic [31:0] INTERRUPT_RW = 32'h0043_00FF;
  localparam logic [31:0] MSI_CAP_RW = 32'h0001_0000;
  localparam logic [31:0] MSI_ADDR_RW = 32'hFFFF_FFFC;
  localparam logic [31:0] MSI_DATA_RW = 32'h0000_FFFF;
  localparam logic [31:0] DEVCTL_RW = 32'h0000_78FF;
  localparam logic [31:0] LNKCTL_RW = 32'h0000_00D8;
  localparam logic [31:0] RTCTL_RW = 32'h0000_000F;
  localparam logic [31:0] DEVCTL2_RW = 32'h0000_0300;
  localparam logic [31:0] LNKCTL2_RW = 32'h0000_000F;

  // read-only values
  localparam logic [31:0] STATUS_VALUE = 32'h0010_0000;
  localparam logic [31:0] CLASS_VALUE = 32'h0604_0001;
  localparam logic [31:0] HEADER_TYPE_VALUE = 32'h0001_0000;
  localparam logic [31:0] PREF_64BIT_VALUE = 32'h0001_0001;
  localparam logic [31:0] CAP_PTR_VALUE = 32'h0000_0040;
  localparam logic [31:0] PM_CAP_VALUE = 32'h0003_4801;
  localparam logic [31:0] PMCSR_NO_SOFT_RESET = 32'h0000_0008;
  localparam logic [31:0] MSI_CAP_VALUE = 32'h0080_6005;
  localparam logic [31:0] PCIE_CAP_VALUE = 32'h0042_0010;
  localparam logic [31:0] DEVCAP_VALUE = 32'h0000_8022;
  localparam logic [31:0] DEVCTL_EXT_TAG = 32'h0000_0100;
  localparam logic [31:0] LNKCAP_VALUE = (32'(PORT) << 24) | 32'h0018_0043;
  localparam logic [31:0] LNKCAP2_VALUE = 32'h0000_000E;
  localparam logic [31:0] VSEC_HEADER_VALUE = 32'h0001_000B;
  localparam logic [31:0] VSEC_ID_VALUE = 32'h04C1_0001;

  // reset values of the stored images
  localparam logic [31:0] DEVCTL_RESET = 32'h0000_2810;
  localparam logic [31:0] LNKCTL2_RESET = 32'h0000_0003;

  // fields inside the images
  localparam int DEVCTL_MPS = 5;
  localparam int LNKCTL_RETRAIN = 5;
  localparam int DEVSTA = 16;
  localparam logic [2:0] MPS_LARGEST = 3'(MPS_512);

  function automatic logic [31:0] lanes(input logic [3:0] enables);
    return {{8{enables[3]}}, {8{enables[2]}}, {8{enables[1]}}, {8{enables[0]}}};
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] value,
                                        input logic [31:0] mask);
    return (old & ~mask) | (value & mask);
  endfunction

  logic [31:0] write_mask;
  logic [31:0] ones_written;
  logic        wr;

  assign wr           = access && write;
  assign write_mask   = lanes(be);
  assign ones_written = wdata & write_mask;

  // stored images
  logic [31:0] command_q;
  logic [31:0] header_q;
  logic [31:0] bus_q;
  logic [31:0] mem_q;
  logic [31:0] pref_q;
  logic [31:0] pref_base_upper_q;
  logic [31:0] pref_limit_upper_q;
  logic [31:0] interrupt_q;
  logic [1:0] power_state_q;
  logic [31:0] msi_cap_q;
  logic [31:0] msi_addr_q;
  logic [31:0] msi_addr_upper_q;
  logic [31:0] msi_data_q;
  logic [31:0] devctl_q;
  logic [DEVSTA_W-1:0] devsta_q;
  logic [31:0] lnkctl_q;
  logic [31:0] rtctl_q;
  logic [31:0] devctl2_q;
  logic [31:0] lnkctl2_q;
  logic [NUM_ERR-1:0] err_mask_q;
  logic [NUM_ERR-1:0] err_severity_q;
  logic [NUM_ERR-1:0] err_contain_en_q;

  logic [31:0] devctl_next;
  logic [1:0] power_state_next;

  always_comb begin
    devctl_next = merge(devctl_q, wdata, write_mask & DEVCTL_RW);
    if (devctl_next[DEVCTL_MPS+:3] > MPS_LARGEST) devctl_next[DEVCTL_MPS+:3] = MPS_LARGEST;
  end

  // D1 and D2 are not supported, so those writes leave the state alone
  always_comb begin
    power_state_next = power_state_q;
    if (be[0] && (wdata[1:0] == 2'b00 || wdata[1:0] == 2'b11)) power_state_next = wdata[1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_q          <= '0;
      header_q           <= '0;
      bus_q              <= '0;
      mem_q              <= '0;
      pref_q             <= '0;
      pref_base_upper_q  <= '0;
      pref_limit_upper_q <= '0;
      interrupt_q        <= '0;
      power_state_q      <= '0;
      msi_cap_q          <= '0;
      msi_addr_q         <= '0;
      msi_addr_upper_q   <= '0;
      msi_data_q         <= '0;
      devctl_q           <= DEVCTL_RESET;
      lnkctl_q           <= '0;
      rtctl_q            <= '0;
      devctl2_q          <= '0;
      lnkctl2_q          <= LNKCTL2_RESET;
      err_mask_q         <= '0;
      err_severity_q     <= ERR_SEVERITY_RESET;
      err_contain_en_q   <= ERR_CONTAIN_RESET;
    end else if (wr) begin
      unique case (dword)
        DW_COMMAND: command_q <= merge(command_q, wdata, write_mask & COMMAND_RW);
        DW_HEADER: header_q <= merge(header_q, wdata, write_mask & HEADER_RW);
        DW_BUS: bus_q <= merge(bus_q, wdata, write_mask & BUS_RW);
        DW_MEM: mem_q <= merge(mem_q, wdata, write_mask & WINDOW_RW);
        DW_PREF: pref_q <= merge(pref_q, wdata, write_mask & WINDOW_RW);
        DW_PREF_BASE_UPPER: pref_base_upper_q <= merge(pref_base_upper_q, wdata, write_mask);
        DW_PREF_LIMIT_UPPER: pref_limit_upper_q <= merge(pref_limit_upper_q, wdata, write_mask);
        DW_INTERRUPT: interrupt_q <= merge(interrupt_q, wdata, write_mask & INTERRUPT_RW);
        DW_PMCSR: power_state_q <= power_state_next;
        DW_MSI_CAP: msi_cap_q <= merge(msi_cap_q, wdata, write_mask & MSI_CAP_RW);
        DW_MSI_ADDR: msi_addr_q <= merge(msi_addr_q, wdata, write_mask & MSI_ADDR_RW);
        DW_MSI_ADDR_UPPER: msi_addr_upper_q <= merge(msi_addr_upper_q, wdata, write_mask);
        DW_MSI_DATA: msi_data_q <= merge(msi_data_q, wdata, write_mask & MSI_DATA_RW);
        DW_DEVCTL: devctl_q <= devctl_next;
        DW_LNKCTL: lnkctl_q <= merge(lnkctl_q, wdata, write_mask & LNKCTL_RW);
        DW_RTCTL: rtctl_q <= merge(rtctl_q, wdata, write_mask & RTCTL_RW);
        DW_DEVCTL2: devctl2_q <= merge(devctl2_q, wdata, write_mask & DEVCTL2_RW);
        DW_LNKCTL2: lnkctl2_q <= merge(lnkctl2_q, wdata, write_mask & LNKCTL2_RW);
        DW_ERR_MASK: begin
          err_mask_q <= NUM_ERR'(merge(32'(err_mask_q), wdata, write_mask & 32'(ERR_VALID_MASK)));
        end
        DW_ERR_SEVERITY: begin
          err_severity_q <=
              NUM_ERR'(merge(32'(err_severity_q), wdata, write_mask & 32'(ERR_UNCORRECTABLE_MASK)));
        end
        DW_CONTAIN_ENABLE: begin
          err_contain_en_q <= NUM_ERR
              '(merge(32'(err_contain_en_q), wdata, write_mask & 32'(ERR_UNCORRECTABLE_MASK)));
        end
        default: ;
      endcase
    end
  end

  // device status, a bit set in the cycle of its clearing write stays set
  logic [DEVSTA_W-1:0] devsta_clear;

  assign devsta_clear = (wr && dword == DW_DEVCTL) ? ones_written[DEVSTA+:DEVSTA_W] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      devsta_q <= '0;
    end else begin
      devsta_q <= (devsta_q & ~devsta_clear) | devsta_set;
    end
  end

  // write strobes, registered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port.retrain     <= 1'b0;
      err_status_clear <= '0;
      hdr_log_clear    <= 1'b0;
      release_port     <= 1'b0;
      trigger          <= 1'b0;
      count_clear      <= '0;
    end else begin
      port.retrain     <= wr && dword == DW_LNKCTL && ones_written[LNKCTL_RETRAIN];
      err_status_clear <= '0;
      if (wr && dword == DW_ERR_STATUS) begin
        err_status_clear <= NUM_ERR'(ones_written) & ERR_VALID_MASK;
      end
      hdr_log_clear <= wr && dword == DW_HDR_LOG_STATUS && ones_written[31];
      release_port  <= wr && dword == DW_CONTAIN_STATUS && ones_written[0];
      trigger       <= wr && dword == DW_CONTAIN_CONTROL && ones_written[0];
      for (int kind = 0; kind < NUM_DISCARD_KINDS; kind++) begin
        count_clear[kind] <= wr && be != '0 && dword == DW_DISCARD + 10'(kind);
      end
    end
  end

  // link status from the boundary
  logic [ 3:0] link_speed;
  logic [ 5:0] link_width;
  logic        link_disable;
  logic [15:0] link_status;

  always_comb begin
    link_speed = 4'd1;
    link_width = '0;
    if (port.link_up) begin
      unique case (port.rate)
        RATE_GEN2: link_speed = 4'd2;
        RATE_GEN3: link_speed = 4'd3;
        default:   link_speed = 4'd1;
      endcase
      unique case (port.width)
        WIDTH_X2: link_width = 6'd2;
        WIDTH_X4: link_width = 6'd4;
        default:  link_width = 6'd1;
      endcase
    end
    link_status      = '0;
    link_status[3:0] = link_speed;
    link_status[9:4] = link_width;
    link_status[11]  = !port.link_up && !link_disable;
    link_status[13]  = port.dl_active;
  end

  // read data
  logic [31:0] contain_status;
  logic [31:0] hdr_log_status;

  always_comb begin
    contain_status        = '0;
    contain_status[0]     = contained;
    contain_status[1]     = seq_active;
    contain_status[6:4]   = step;
    contain_status[12:8]  = reason;
    contain_status[16]    = link_disable;
    contain_status[23:20] = forced;
    contain_status[24]    = incomplete;
    hdr_log_status        = '0;
    hdr_log_status[4:0]   = log_first;
    hdr_log_status[8]     = log_has_header;
    hdr_log_status[31]    = log_valid;
  end

  always_comb begin
    rdata = '0;
    unique case (dword)
      DW_ID: rdata = {PORT_DEVICE_ID, VENDOR_ID};
      DW_COMMAND: rdata = STATUS_VALUE | (command_q & COMMAND_RW);
      DW_CLASS: rdata = CLASS_VALUE;
      DW_HEADER: rdata = HEADER_TYPE_VALUE | (header_q & HEADER_RW);
      DW_BUS: rdata = bus_q & BUS_RW;
      DW_MEM: rdata = mem_q & WINDOW_RW;
      DW_PREF: rdata = PREF_64BIT_VALUE | (pref_q & WINDOW_RW);
      DW_PREF_BASE_UPPER: rdata = pref_base_upper_q;
      DW_PREF_LIMIT_UPPER: rdata = pref_limit_upper_q;
      DW_CAP_PTR: rdata = CAP_PTR_VALUE;
      DW_INTERRUPT: rdata = interrupt_q & INTERRUPT_RW;
      DW_PM_CAP: rdata = PM_CAP_VALUE;
      DW_PMCSR: rdata = PMCSR_NO_SOFT_RESET | 32'(power_state_q);
      DW_MSI_CAP: rdata = MSI_CAP_VALUE | (msi_cap_q & MSI_CAP_RW);
      DW_MSI_ADDR: rdata = msi_addr_q & MSI_ADDR_RW;
      DW_MSI_ADDR_UPPER: rdata = msi_addr_upper_q;
      DW_MSI_DATA: rdata = msi_data_q & MSI_DATA_RW;
      DW_PCIE_CAP: rdata = PCIE_CAP_VALUE;
      DW_DEVCAP: rdata = DEVCAP_VALUE;
      DW_DEVCTL:
      rdata = {12'd0, devsta_q, DEVCTL_EXT_TAG[15:0] | (devctl_q[15:0] & DEVCTL_RW[15:0])};
      DW_LNKCAP: rdata = LNKCAP_VALUE;
      DW_LNKCTL: rdata = {link_status, lnkctl_q[15:0] & LNKCTL_RW[15:0]};
      DW_RTCTL: rdata = rtctl_q & RTCTL_RW;
      DW_DEVCTL2: rdata = devctl2_q & DEVCTL2_RW;
      DW_LNKCAP2: rdata = LNKCAP2_VALUE;
      DW_LNKCTL2: rdata = lnkctl2_q & LNKCTL2_RW;
      DW_VSEC_HEADER: rdata = VSEC_HEADER_VALUE;
      DW_VSEC_ID: rdata = VSEC_ID_VALUE;
      DW_ERR_STATUS: rdata = 32'(err_status & ERR_VALID_MASK);
      DW_ERR_MASK: rdata = 32'(err_mask_q & ERR_VALID_MASK);
      DW_ERR_SEVERITY: rdata = 32'(err_severity_q & ERR_UNCORRECTABLE_MASK);
      DW_CONTAIN_ENABLE: rdata = 32'(err_contain_en_q & ERR_UNCORRECTABLE_MASK);
      DW_CONTAIN_STATUS: rdata = contain_status;
      DW_HDR_LOG_STATUS: rdata = hdr_log_status;
      DW_HDR_LOG: rdata = log_header[0];
      DW_HDR_LOG + 10'd1: rdata = log_header[1];
      DW_HDR_LOG + 10'd2: rdata = log_header[2];
      DW_HDR_LOG + 10'd3: rdata = log_header[3];
      DW_DISCARD: rdata = count[DISCARD_POSTED];
      DW_DISCARD + 10'd1: rdata = count[DISCARD_NONPOSTED];
      DW_DISCARD + 10'd2: rdata = count[DISCARD_COMPLETION];
      DW_DISCARD + 10'd3: rdata = count[DISCARD_REPLAY];
      DW_DISCARD + 10'd4: rdata = count[DISCARD_UNCORR];
      DW_DISCARD + 10'd5: rdata = count[DISCARD_MSG_DROPPED];
      default: rdata = '0;
    endcase
  end

  // datapath fields
  assign port.mem_base       = mem_q[15:4];
  assign port.mem_limit      = mem_q[31:20];
  assign port.pref_base      = {pref_base_upper_q, pref_q[15:4]};
  assign port.pref_limit     = {pref_limit_upper_q, pref_q[31:20]};
  assign port.sec_bus        = bus_q[15:8];
  assign port.sub_bus        = bus_q[23:16];
  assign port.mem_enable     = command_q[1];
  assign port.bus_master     = command_q[2];
  assign port.hot_reset      = interrupt_q[22];
  assign port.mps            = wk_mps_e'(devctl_q[DEVCTL_MPS+:2]);
  assign port.rcb_128        = lnkctl_q[3];
  assign port.ido_req_en     = devctl2_q[8];
  assign port.ido_cpl_en     = devctl2_q[9];

  assign link_disable        = contained || lnkctl_q[4] || interrupt_q[22];
  assign port.link_disable   = link_disable;

  assign port.err_mask       = err_mask_q;
  assign port.err_contain_en = err_contain_en_q;

  // to the containment unit
  assign err_mask            = err_mask_q;
  assign err_severity        = err_severity_q;
  assign err_contain_en      = err_contain_en_q;
  assign report_en           = devctl_q[DEVSTA_W-1:0];
  assign root_en             = rtctl_q[NUM_KINDS-1:0];
  assign hot_reset           = interrupt_q[22];

  assign msi_enabled         = msi_cap_q[16] && command_q[2];
  assign msi_addr            = {msi_addr_upper_q, msi_addr_q[31:2]};
  assign msi_data            = msi_data_q[15:0];

endmodule
