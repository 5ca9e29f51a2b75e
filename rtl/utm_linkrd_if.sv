// Next-cell read of the cell link RAM by dequeue, granted every cycle
interface utm_linkrd_if;
  import utm_pkg::*;

  logic  rd_valid;
  cell_t rd_cell;

  // One cycle after rd_valid
  cell_t rd_next;

  modport reader(output rd_valid, rd_cell, input rd_next);
  modport bufmgr(input rd_valid, rd_cell, output rd_next);
endinterface
