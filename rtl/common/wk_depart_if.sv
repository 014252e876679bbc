interface wk_depart_if;
  import wk_pkg::*;

  // tag of a host request whose sop beat is leaving input 8
  logic             check;
  logic [TAG_W-1:0] tag;

  // the tag is still held by this request, so the request may cross
  logic             live;

  modport voq(output check, tag, input live);
  modport tracker(input check, tag, output live);
endinterface
