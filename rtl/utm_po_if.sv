// Pushout run started by admission, the class figures it evicts against, and its victims
interface utm_po_if;
  import utm_pkg::*;

  // Classes the arrival under decision may evict from
  logic [NumClasses-1:0] victim_classes;

  // O - R per class, live
  logic signed [CountWidth:0] excess[NumClasses];

  // Decision cycle of a pushout-class arrival, in which pushout may offer its
  // candidate's unlink before the decision is known
  logic decide;

  // Start of a run, in the cycle after its decide, with the shared space s - F
  // still missing (always positive)
  logic start;
  count_t deficit;

  // Each victim's charge returned to its class, a one-cycle strobe
  logic credit_valid;
  class_t credit_class;
  pkt_cells_t credit_cells;

  // The arrival fits, a one-cycle strobe that ends the run
  logic done;

  modport admit(
      output victim_classes, excess, decide, start, deficit,
      input credit_valid, credit_class, credit_cells, done
  );
  modport pushout(
      input victim_classes, excess, decide, start, deficit,
      output credit_valid, credit_class, credit_cells, done
  );
endinterface
