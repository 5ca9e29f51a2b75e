// Packet opened and linked by the buffer writer
interface utm_qlink_if;
  import utm_pkg::*;

  // First cell of a packet being written, a one-cycle strobe
  logic   open_valid;
  cell_t  open_first;

  // Link at packet end
  logic   valid;
  logic   ready;
  queue_t queue;
  cell_t  first;
  cell_t  last;
  len_t   length;

  modport writer(
      output open_valid, open_first,
      output valid, queue, first, last, length,
      input ready
  );
  modport qmgr(input open_valid, open_first, input valid, queue, first, last, length, output ready);
endinterface
