interface wk_depart_if;
  import wk_pkg::*;

  // tag of a host request whose sop beat is leaving input 8
  logic             check;
  logic [TAG_W-1:0] tag;

  // the tag is still held by this request, so the request may cross
  logic             live;

  // input 8 has reinitialized, so every request queued in it is gone
  logic             purge;

  // input 8 holds no request, counted from its first beat to its departure
  logic             empty;

  modport voq(output check, tag, purge, empty, input live);
  modport tracker(input check, tag, purge, empty, output live);
endinterface
