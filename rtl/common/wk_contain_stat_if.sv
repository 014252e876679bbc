interface wk_contain_stat_if;
  import wk_pkg::*;
  import wk_reg_pkg::*;

  // error controls from the configuration space, per root port
  logic             [NUM_ROOT_PORTS-1:0][          NUM_ERR-1:0]              err_mask;
  logic             [NUM_ROOT_PORTS-1:0][          NUM_ERR-1:0]              err_severity;
  logic             [NUM_ROOT_PORTS-1:0][          NUM_ERR-1:0]              err_contain_en;
  logic             [NUM_ROOT_PORTS-1:0][         DEVSTA_W-1:0]              report_en;
  logic             [NUM_ROOT_PORTS-1:0][        NUM_KINDS-1:0]              root_en;
  logic             [NUM_ROOT_PORTS-1:0]                                     hot_reset;

  // register writes, one-cycle strobes
  logic             [NUM_ROOT_PORTS-1:0][          NUM_ERR-1:0]              err_status_clear;
  logic             [NUM_ROOT_PORTS-1:0]                                     hdr_log_clear;
  logic             [NUM_ROOT_PORTS-1:0]                                     release_port;
  logic             [NUM_ROOT_PORTS-1:0]                                     trigger;
  logic             [NUM_ROOT_PORTS-1:0][NUM_DISCARD_KINDS-1:0]              count_clear;

  // error state, in register layout
  logic             [NUM_ROOT_PORTS-1:0][          NUM_ERR-1:0]              err_status;
  logic             [NUM_ROOT_PORTS-1:0][         REASON_W-1:0]              log_first;
  logic             [NUM_ROOT_PORTS-1:0]                                     log_has_header;
  logic             [NUM_ROOT_PORTS-1:0]                                     log_valid;
  logic             [NUM_ROOT_PORTS-1:0][   HDR_LOG_DWORDS-1:0][       31:0] log_header;
  logic             [NUM_ROOT_PORTS-1:0][NUM_DISCARD_KINDS-1:0][COUNT_W-1:0] count;

  // containment state
  logic             [NUM_ROOT_PORTS-1:0]                                     contained;
  logic             [NUM_ROOT_PORTS-1:0]                                     seq_active;
  wk_contain_step_e [NUM_ROOT_PORTS-1:0]                                     step;
  logic             [NUM_ROOT_PORTS-1:0][         REASON_W-1:0]              reason;
  logic             [NUM_ROOT_PORTS-1:0][  NUM_BOUND_STEPS-1:0]              forced;
  logic             [NUM_ROOT_PORTS-1:0]                                     incomplete;

  // events for device status and the block interrupt, one-cycle pulses
  logic             [NUM_ROOT_PORTS-1:0][         DEVSTA_W-1:0]              devsta_set;
  logic             [NUM_ROOT_PORTS-1:0]                                     port_error;
  logic             [NUM_ROOT_PORTS-1:0]                                     port_contained;
  logic                                                                      host_error;

  // msi at the end of a containment sequence, held until done
  logic                                                                      msi_req;
  logic             [        PORT_W-1:0]                                     msi_port;
  logic                                                                      msi_done;

  modport contain(
      input err_mask, err_severity, err_contain_en, report_en, root_en, hot_reset,
      err_status_clear, hdr_log_clear, release_port, trigger, count_clear, msi_done,
      output err_status, log_first, log_has_header, log_valid, log_header, count, contained,
      seq_active, step, reason, forced, incomplete, devsta_set, port_error, port_contained, host_error, msi_req,
      msi_port
  );
  modport cfg(
      output err_mask, err_severity, err_contain_en, report_en, root_en, hot_reset,
      err_status_clear, hdr_log_clear, release_port, trigger, count_clear, msi_done,
      input err_status, log_first, log_has_header, log_valid, log_header, count, contained,
      seq_active, step, reason, forced, incomplete, devsta_set, port_error, port_contained, host_error, msi_req,
      msi_port
  );
endinterface
