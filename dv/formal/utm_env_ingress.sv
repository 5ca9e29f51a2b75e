// Free stand-in for the ingress at packet level: requests, opens, links and discards
module utm_env_ingress
  import utm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         start,
    input queue_t       fresh_queue,
    input class_t       fresh_class,
    input len_t         fresh_length,
    input logic         open_now,
    input cell_t        open_cell,
    input cell_t        open_last,
    input logic         finish,
    input logic         spoil,
          utm_adm_if    adm,
          utm_qlink_if  qlink,
          utm_splice_if discard_splice,
          utm_credit_if discard_credit,
          utm_splice_if release_splice,
          utm_splice_if pushout_splice,
          utm_stat_if   stat
);

  typedef struct packed {
    queue_t queue;
    class_t klass;
    len_t   length;
  } arrival_t;

  arrival_t fresh;

  typedef enum logic [1:0] {
    WriteIdle,
    WriteBody,
    WriteLink,
    WriteSplice
  } write_e;

  logic requesting;
  logic waiting;
  arrival_t request;
  arrival_t admitted[2];
  class_t admitted_class[2];
  logic [1:0] count;
  write_e write_state;
  arrival_t writing;
  class_t writing_class;
  cell_t first;
  cell_t last;
  logic [NumCells-1:0] live;
  logic pull;
  logic push;

  assign fresh = '{queue: fresh_queue, klass: fresh_class, length: fresh_length};

  // Admission requests one at a time, for legal lengths only
  assign adm.req_valid = requesting;
  assign adm.req_queue = request.queue;
  assign adm.req_class = request.klass;
  assign adm.req_length = request.length;
  assign adm.req_cells = cells_of(request.length);

  always_comb begin
    if (rst_n && start && !requesting && !waiting) begin
      assume ((fresh.length >= len_t'(MinLenBytes)) && (fresh.length <= len_t'(MaxLenBytes)));
    end
  end

  assign push = adm.resp_valid && adm.resp_admit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      requesting <= 1'b0;
      waiting    <= 1'b0;
    end else begin
      if (!requesting && !waiting && start && (count != 2'd2)) begin
        requesting <= 1'b1;
        request    <= fresh;
      end else if (requesting && adm.req_ready) begin
        requesting <= 1'b0;
        waiting    <= 1'b1;
      end else if (adm.resp_valid) begin
        waiting <= 1'b0;
      end
    end
  end

  // Admitted packets wait for the writer in arrival order
  assign pull = (write_state == WriteIdle) && (count != '0) && open_now && !live[open_cell];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + 2'(push) - 2'(pull);
    end
    if (pull) begin
      admitted[0] <= admitted[1];
      admitted_class[0] <= admitted_class[1];
    end
    if (push) begin
      admitted[count-2'(pull)] <= request;
      admitted_class[count-2'(pull)] <= adm.resp_class;
    end
  end

  // Writer: open on a free first cell, then link or discard
  assign qlink.open_valid = pull;
  assign qlink.open_first = open_cell;
  assign qlink.valid = (write_state == WriteLink);
  assign qlink.queue = writing.queue;
  assign qlink.first = first;
  assign qlink.last = last;
  assign qlink.length = writing.length;
  assign discard_splice.valid = (write_state == WriteSplice);
  assign discard_splice.first = first;
  assign discard_splice.last = last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_state <= WriteIdle;
    end else begin
      unique case (write_state)
        WriteIdle: if (pull) write_state <= WriteBody;
        WriteBody: if (finish) write_state <= spoil ? WriteSplice : WriteLink;
        WriteLink: if (qlink.ready) write_state <= WriteIdle;
        default:   if (discard_splice.ready) write_state <= WriteIdle;
      endcase
    end
    if (pull) begin
      writing       <= admitted[0];
      writing_class <= admitted_class[0];
      first         <= open_cell;
      last          <= open_last;
    end
  end

  // Discard credit in the cycle the splice is taken
  assign discard_credit.valid = discard_splice.valid && discard_splice.ready;
  assign discard_credit.klass = writing_class;
  assign discard_credit.cells = cells_of(writing.length);

  // First cells of packets alive, so a new packet never reuses one
  always_ff @(posedge clk) begin
    for (int c = 0; c < NumCells; c++) begin
      if (!rst_n) begin
        live[c] <= 1'b0;
      end else if (pull && (open_cell == cell_t'(c))) begin
        live[c] <= 1'b1;
      end else if ((discard_splice.valid && discard_splice.ready &&
                    (discard_splice.first == cell_t'(c))) ||
                   (release_splice.valid && release_splice.ready &&
                    (release_splice.first == cell_t'(c))) ||
                   (pushout_splice.valid && pushout_splice.ready &&
                    (pushout_splice.first == cell_t'(c)))) begin
        live[c] <= 1'b0;
      end
    end
  end

  assign stat.len_drop = 1'b0;
  assign stat.len_drop_queue = '0;
  assign stat.discard = discard_credit.valid;
  assign stat.discard_queue = writing.queue;

endmodule
