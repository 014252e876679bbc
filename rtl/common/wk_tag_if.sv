interface wk_tag_if;
  import wk_pkg::*;

  localparam int CTX_W = 8;

  // tag allocation
  logic                    alloc_valid;
  logic                    alloc_ready;
  logic [       TAG_W-1:0] alloc_tag;
  logic                    alloc_config;
  logic                    alloc_write;
  logic [      PORT_W-1:0] alloc_port;
  logic [BYTE_COUNT_W-1:0] alloc_byte_count;
  logic [             6:0] alloc_lower_addr;
  logic [       CTX_W-1:0] alloc_ctx;

  // completion lookup
  logic                    lookup_valid;
  logic                    lookup_ready;
  logic [       TAG_W-1:0] lookup_tag;
  logic [            15:0] lookup_requester_id;
  // the completer is checked by port, the full id only travels for the header log
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            15:0] lookup_completer_id;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [      PORT_W-1:0] lookup_port;
  logic [             2:0] lookup_status;
  logic                    lookup_poisoned;
  logic [BYTE_COUNT_W-1:0] lookup_byte_count;
  logic [             6:0] lookup_lower_addr;
  logic [       LEN_W-1:0] lookup_length;

  // lookup result, one per lookup in lookup order
  logic                    result_valid;
  logic                    result_match;
  logic                    result_final;
  logic                    result_error;
  logic                    result_config;
  logic                    result_write;
  logic [       CTX_W-1:0] result_ctx;

  // a tagged request taken by input 8
  logic                    enter_valid;
  logic [ TAG_INDEX_W-1:0] enter_index;

  // a tagged request dropped toward a blocked port before it entered input 8
  logic                    drop_valid;
  logic [       TAG_W-1:0] drop_tag;

  // tag ended without a completion
  logic                    end_ready;
  logic                    end_valid;
  logic [       TAG_W-1:0] end_tag;
  logic                    end_timeout;
  // the bridge answers by tag context, the port is kept for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic [      PORT_W-1:0] end_port;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                    end_config;
  logic                    end_write;
  logic [       CTX_W-1:0] end_ctx;

  modport bridge(
      output alloc_valid, alloc_config, alloc_write, alloc_port, alloc_byte_count,
      alloc_lower_addr, alloc_ctx,
      input alloc_ready, alloc_tag,
      output lookup_valid, lookup_tag, lookup_requester_id, lookup_completer_id, lookup_port,
      lookup_status, lookup_poisoned, lookup_byte_count, lookup_lower_addr, lookup_length,
      input lookup_ready,
      input result_valid, result_match, result_final, result_error, result_config, result_write,
      result_ctx,
      output enter_valid, enter_index,
      output drop_valid, drop_tag,
      input end_valid, end_tag, end_timeout, end_port, end_config, end_write, end_ctx,
      output end_ready
  );
  modport tracker(
      input alloc_valid, alloc_config, alloc_write, alloc_port, alloc_byte_count,
      alloc_lower_addr, alloc_ctx,
      output alloc_ready, alloc_tag,
      input lookup_valid, lookup_tag, lookup_requester_id, lookup_completer_id, lookup_port,
      lookup_status, lookup_poisoned, lookup_byte_count, lookup_lower_addr, lookup_length,
      output lookup_ready,
      output result_valid, result_match, result_final, result_error, result_config, result_write,
      result_ctx,
      input enter_valid, enter_index,
      input drop_valid, drop_tag,
      output end_valid, end_tag, end_timeout, end_port, end_config, end_write, end_ctx,
      input end_ready
  );
  modport voq(input end_valid, end_tag, end_timeout, end_port);
endinterface
