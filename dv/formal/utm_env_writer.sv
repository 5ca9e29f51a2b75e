// Free stand-in for the buffer writer: a cell per cycle, then a link or a discard
module utm_env_writer
  import utm_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         grow,
    input logic         finish,
    input logic         spoil,
    input queue_t       queue,
    input len_t         length,
          utm_cell_if   cells,
          utm_qlink_if  qlink,
          utm_splice_if discard_splice,
          utm_credit_if discard_credit,
          utm_class_if  cls
);

  typedef enum logic [1:0] {
    WriterIdle,
    WriterBody,
    WriterLink,
    WriterSplice
  } writer_e;

  writer_e state;
  cell_t first;
  cell_t last;
  pkt_cells_t count;
  queue_t link_queue;
  len_t link_length;
  logic take;
  logic close;

  // Take a cell to open a packet or to grow it
  assign take = cells.free_valid && grow && (((state == WriterIdle) && rst_n) ||
      ((state == WriterBody) && (count != pkt_cells_t'(MaxPktCells))));
  assign close = (state == WriterBody) && !take && finish;

  assign cells.free_take = take;
  assign cells.chain_valid = take && (state == WriterBody);
  assign cells.chain_cell = last;
  assign cells.chain_next = cells.free_cell;
  assign qlink.open_valid = take && (state == WriterIdle);
  assign qlink.open_first = cells.free_cell;

  // A link carries a length that fills exactly the cells written
  always_comb begin
    if (rst_n && close && !spoil) begin
      assume ((length >= len_t'(MinLenBytes)) && (length <= len_t'(MaxLenBytes)) &&
              (cells_of(length) == count));
    end
  end

  assign qlink.valid = (state == WriterLink);
  assign qlink.queue = link_queue;
  assign qlink.first = first;
  assign qlink.last = last;
  assign qlink.length = link_length;
  assign discard_splice.valid = (state == WriterSplice);
  assign discard_splice.first = first;
  assign discard_splice.last = last;
  assign discard_credit.valid = discard_splice.valid && discard_splice.ready;
  assign discard_credit.klass = cls.queue_class[link_queue];
  assign discard_credit.cells = count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= WriterIdle;
      count <= '0;
    end else begin
      unique case (state)
        WriterIdle: begin
          if (take) begin
            state <= WriterBody;
            count <= pkt_cells_t'(1);
          end
        end
        WriterBody: begin
          if (take) begin
            count <= count + 1'b1;
          end else if (finish) begin
            state <= spoil ? WriterSplice : WriterLink;
          end
        end
        WriterLink: begin
          if (qlink.ready) state <= WriterIdle;
        end
        default: begin
          if (discard_splice.ready) state <= WriterIdle;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      last <= cells.free_cell;
    end
    if (take && (state == WriterIdle)) begin
      first <= cells.free_cell;
    end
    if (close) begin
      link_queue  <= queue;
      link_length <= length;
    end
  end

endmodule
