// Cells returned to a class counter by a release or a discard, always accepted
interface utm_credit_if;
  import utm_pkg::*;

  logic valid;
  class_t klass;
  pkt_cells_t cells;

  modport source(output valid, klass, cells);
  modport admit(input valid, klass, cells);
endinterface
