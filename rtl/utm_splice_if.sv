// Return of one whole packet, first to last cell, to the free list
interface utm_splice_if;
  import utm_pkg::*;

  logic  valid;
  logic  ready;
  cell_t first;
  cell_t last;

  modport source(output valid, first, last, input ready);
  modport bufmgr(input valid, first, last, output ready);
endinterface
