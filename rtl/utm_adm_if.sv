// Admission request from the ingress and its answer
interface utm_adm_if;
  import utm_pkg::*;

  // Request, one outstanding at a time
  logic req_valid;
  logic req_ready;
  queue_t req_queue;
  class_t req_class;
  len_t req_length;
  pkt_cells_t req_cells;

  // Answer, a one-cycle strobe some cycles after the request is taken
  logic resp_valid;
  logic resp_admit;
  class_t resp_class;

  modport ingress(
      output req_valid, req_queue, req_class, req_length, req_cells,
      input req_ready,
      input resp_valid, resp_admit, resp_class
  );
  modport admit(
      input req_valid, req_queue, req_class, req_length, req_cells,
      output req_ready,
      output resp_valid, resp_admit, resp_class
  );
endinterface
