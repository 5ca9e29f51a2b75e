// Free cells offered to the buffer writer, and the chain writes it makes
interface utm_cell_if;
  import utm_pkg::*;

  // Prefetched free cell, taken by a one-cycle strobe
  logic  free_valid;
  cell_t free_cell;
  logic  free_take;

  // Chain write: link[chain_cell] = chain_next, always accepted
  logic  chain_valid;
  cell_t chain_cell;
  cell_t chain_next;

  modport writer(
      input free_valid, free_cell,
      output free_take,
      output chain_valid, chain_cell, chain_next
  );
  modport bufmgr(
      output free_valid, free_cell,
      input free_take,
      input chain_valid, chain_cell, chain_next
  );
endinterface
