// Pushout run started by admission, and the victims it evicts
interface utm_po_if;
  import utm_pkg::*;

  // Start of a run for an arrival of arrival_class that needs need_cells of shared space
  logic start;
  class_t arrival_class;
  count_t need_cells;

  // Evictable cells per class, the terms of E
  count_t evictable[NumClasses];

  // Each victim's charge returned to its class, a one-cycle strobe
  logic credit_valid;
  class_t credit_class;
  pkt_cells_t credit_cells;

  // The arrival fits, a one-cycle strobe that ends the run
  logic done;

  modport admit(
      output start, arrival_class, need_cells, evictable,
      input credit_valid, credit_class, credit_cells, done
  );
  modport pushout(
      input start, arrival_class, need_cells, evictable,
      output credit_valid, credit_class, credit_cells, done
  );
endinterface
