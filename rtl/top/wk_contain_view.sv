module wk_contain_view
  import wk_pkg::*;
(
    wk_contain_if.unit master,
    wk_contain_if.ctrl view
);

  assign view.contained    = master.contained;
  assign view.blocked      = master.blocked;
  assign view.held         = master.held;
  assign view.flush_valid  = master.flush_valid;
  assign view.flush_port   = master.flush_port;
  assign view.reasm_valid  = master.reasm_valid;
  assign view.reasm_port   = master.reasm_port;
  assign view.reasm_force  = master.reasm_force;
  assign view.tags_valid   = master.tags_valid;
  assign view.tags_port    = master.tags_port;
  assign view.answer_valid = master.answer_valid;
  assign view.answer_port  = master.answer_port;

endmodule
