interface wk_order_if;
  import wk_pkg::*;
  import wk_voq_pkg::*;

  // head units, the unit behind each head, and occupancy of the store
  wk_head_t   [   NUM_SQ-1:0]                              head;
  wk_head_t   [   NUM_SQ-1:0]                              next;
  logic       [   NUM_SQ-1:0]                              head_new;
  logic       [NUM_PORTS-1:0][   WEIGHT_W-1:0]             cells;
  logic       [NUM_PORTS-1:0]                              flushing;

  // ordering events, at most one of each kind per cycle
  logic                                                    posted_in;
  logic       [   PORT_W-1:0]                              posted_in_voq;
  logic       [   HASH_W-1:0]                              posted_in_hash;
  logic                                                    unit_in;
  logic       [   PORT_W-1:0]                              unit_in_voq;
  logic                                                    posted_out;
  logic       [   PORT_W-1:0]                              posted_out_voq;
  // a grant can end two posted units, the head and the one behind it
  logic       [          1:0][     TLPS_W-1:0]             posted_out_tlps;
  logic       [          1:0][ CELL_BEATS-1:0][HASH_W-1:0] posted_out_hash;
  logic                                                    clear;
  logic       [   PORT_W-1:0]                              clear_voq;
  logic                                                    reinit;

  // counters and head selection back to the store
  logic       [NUM_PORTS-1:0][    STAMP_W-1:0]             posted_count;
  logic       [NUM_PORTS-1:0][    STAMP_W-1:0]             arrival_count;
  wk_class_e  [NUM_PORTS-1:0]                              sel_cls;
  wk_mps_e    [NUM_PORTS-1:0]                              sel_split;
  wk_credit_t [NUM_PORTS-1:0][NUM_CLASSES-1:0]             initial_credit;

  modport store(
      output head, next, head_new, cells, flushing, posted_in, posted_in_voq, posted_in_hash, unit_in,
      unit_in_voq, posted_out, posted_out_voq, posted_out_tlps, posted_out_hash, clear, clear_voq,
      reinit,
      input posted_count, arrival_count, sel_cls, sel_split, initial_credit
  );
  modport order(
      input head, next, head_new, cells, flushing, posted_in, posted_in_voq, posted_in_hash, unit_in,
      unit_in_voq, posted_out, posted_out_voq, posted_out_tlps, posted_out_hash, clear, clear_voq,
      reinit,
      output posted_count, arrival_count, sel_cls, sel_split, initial_credit
  );
endinterface
