// Bound checker of the ingress
module utm_ingress_sva
  import utm_pkg::*;
#(
    parameter int unsigned FifoDepth = 16,
    parameter int unsigned RingDepth = 16,
    localparam int unsigned LevelWidth = $clog2(FifoDepth + 1),
    localparam int unsigned RingPtrWidth = $clog2(RingDepth) + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                   s_axis_tvalid,
    input logic                   s_axis_tready,
    input logic [  DataWidth-1:0] s_axis_tdata,
    input logic [  KeepWidth-1:0] s_axis_tkeep,
    input logic                   s_axis_tlast,
    input logic [InUserWidth-1:0] s_axis_tuser,

    input logic       req_valid,
    input logic       req_ready,
    input queue_t     req_queue,
    input class_t     req_class,
    input len_t       req_length,
    input pkt_cells_t req_cells,
    input logic       resp_valid,

    input logic  free_valid,
    input cell_t free_cell,
    input logic  free_take,
    input logic  chain_valid,
    input cell_t chain_cell,
    input cell_t chain_next,

    input logic   link_valid,
    input logic   link_ready,
    input queue_t link_queue,
    input cell_t  link_first,
    input cell_t  link_last,
    input len_t   link_length,

    input logic  splice_valid,
    input logic  splice_ready,
    input cell_t splice_first,
    input cell_t splice_last,

    input logic credit_valid,

    input logic                     data_en,
    input logic [DataAddrWidth-1:0] data_addr,

    // Internal
    input logic                    fifo_push,
    input logic                    fifo_pop,
    input logic                    fifo_out_valid,
    input logic [  LevelWidth-1:0] fifo_count,
    input logic                    in_valid,
    input logic [RingPtrWidth-1:0] ring_write_ptr,
    input logic [RingPtrWidth-1:0] ring_read_ptr,
    input logic                    write,
    input logic                    write_first,
    input len_t                    write_length
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Reset
  a_tready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_axis_tready)
  else $error("s_axis_tready high in reset");

  // AXI4-Stream source rules
  a_source_holds_valid :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid)
  else $error("source violation: TVALID dropped before TREADY");

  a_source_holds_beat :
  assert property (s_axis_tvalid && !s_axis_tready |=> $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tkeep
  ) && $stable(
      s_axis_tlast
  ) && $stable(
      s_axis_tuser
  ))
  else $error("source violation: beat changed before TREADY");

  // Beat FIFO
  a_fifo_no_overflow :
  assert property (fifo_push |-> fifo_count < LevelWidth'(FifoDepth))
  else $error("beat FIFO pushed while full");

  a_fifo_no_underflow :
  assert property (fifo_pop |-> fifo_out_valid)
  else $error("beat FIFO popped while empty");

  a_fifo_with_input_fits :
  assert property (32'(fifo_count) + 32'(in_valid) <= FifoDepth)
  else $error("more beats held than the FIFO has places");

  a_ring_fits :
  assert property (RingPtrWidth'(ring_write_ptr - ring_read_ptr) <= RingPtrWidth'(RingDepth))
  else $error("header ring overflow");

  // Admission request
  logic outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
    end else if (req_valid && req_ready) begin
      outstanding <= 1'b1;
    end else if (resp_valid) begin
      outstanding <= 1'b0;
    end
  end

  a_one_request :
  assert property (req_valid |-> !outstanding)
  else $error("admission request while one is outstanding");

  a_answer_expected :
  assert property (resp_valid |-> outstanding)
  else $error("admission answer with no request outstanding");

  a_request_stable :
  assert property (req_valid && !req_ready |=> req_valid && $stable(
      req_queue
  ) && $stable(
      req_class
  ) && $stable(
      req_length
  ) && $stable(
      req_cells
  ))
  else $error("admission request changed before it was taken");

  a_request_cells :
  assert property (req_valid |-> req_cells == cells_of(req_length))
  else $error("admission request cells disagree with its length");

  a_request_length :
  assert property (req_valid |-> req_length >= len_t'(MinLenBytes) &&
                   req_length <= len_t'(MaxLenBytes))
  else $error("admission request for a length out of range");

  a_credit_before_request :
  assert property ($rose(req_valid) |-> !credit_valid && !$past(credit_valid))
  else $error("request issued within two cycles of a discard credit");

  a_credit_when_idle :
  assert property (credit_valid |-> !req_valid && !outstanding)
  else $error("discard credit while a later request is under way");

  // Writer length
  logic [PktBeatsWidth-1:0] written;
  logic [PktBeatsWidth-1:0] beat_limit;
  cell_t last_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written    <= '0;
      beat_limit <= '0;
    end else if (write && write_first) begin
      written    <= PktBeatsWidth'(1);
      beat_limit <= beats_of(write_length);
    end else if (write) begin
      written <= written + 1'b1;
    end
  end

  a_write_within_length :
  assert property (write && !write_first |-> written < beat_limit)
  else $error("beat written past the declared length");

  a_write_beat_index :
  assert property (write && !write_first |=> data_en && data_addr[BeatWidth-1:0] == BeatWidth'(
      $past(
      written
  )))
  else $error("beat written at the wrong place in its cell");

  // Cells and chains
  always_ff @(posedge clk) begin
    if (free_take) begin
      last_taken <= free_cell;
    end
  end

  a_write_current_cell :
  assert property (data_en |-> data_addr[DataAddrWidth-1:BeatWidth] == last_taken)
  else $error("beat written outside the cell taken last");

  a_take_offered :
  assert property (free_take |-> free_valid)
  else $error("free cell taken while none is offered");

  a_chain_after_first :
  assert property (chain_valid |-> $past(free_take) && !$past(write && write_first))
  else $error("chain write for the first cell of a packet");

  a_chain_every_later_cell :
  assert property (free_take && !(write && write_first) |=> chain_valid)
  else $error("cell after the first taken without a chain write");

  a_chain_cells :
  assert property (free_take && !(write && write_first) |=> chain_next == $past(
      free_cell
  ) && chain_cell == $past(
      last_taken
  ))
  else $error("chain write links the wrong cells");

  // Link and splice
  a_link_stable :
  assert property (link_valid && !link_ready |=> link_valid && $stable(
      link_queue
  ) && $stable(
      link_first
  ) && $stable(
      link_last
  ) && $stable(
      link_length
  ))
  else $error("link changed before it was taken");

  a_link_after_write :
  assert property ($rose(link_valid) |-> $past(data_en))
  else $error("link raised without a last beat written just before");

  a_splice_stable :
  assert property (splice_valid && !splice_ready |=> splice_valid && $stable(
      splice_first
  ) && $stable(
      splice_last
  ))
  else $error("discard splice changed before it was taken");

endmodule

bind utm_ingress utm_ingress_sva u_ingress_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tdata  (s_axis_tdata),
    .s_axis_tkeep  (s_axis_tkeep),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tuser  (s_axis_tuser),
    .req_valid     (adm.req_valid),
    .req_ready     (adm.req_ready),
    .req_queue     (adm.req_queue),
    .req_class     (adm.req_class),
    .req_length    (adm.req_length),
    .req_cells     (adm.req_cells),
    .resp_valid    (adm.resp_valid),
    .free_valid    (cells.free_valid),
    .free_cell     (cells.free_cell),
    .free_take     (cells.free_take),
    .chain_valid   (cells.chain_valid),
    .chain_cell    (cells.chain_cell),
    .chain_next    (cells.chain_next),
    .link_valid    (qlink.valid),
    .link_ready    (qlink.ready),
    .link_queue    (qlink.queue),
    .link_first    (qlink.first),
    .link_last     (qlink.last),
    .link_length   (qlink.length),
    .splice_valid  (discard_splice.valid),
    .splice_ready  (discard_splice.ready),
    .splice_first  (discard_splice.first),
    .splice_last   (discard_splice.last),
    .credit_valid  (discard_credit.valid),
    .data_en       (data_wr.en),
    .data_addr     (data_wr.addr),
    .fifo_push     (beat_store),
    .fifo_pop      (fifo_pop),
    .fifo_out_valid(fifo_head_valid),
    .fifo_count    (fifo_count),
    .in_valid      (in_valid),
    .ring_write_ptr(write_ptr),
    .ring_read_ptr (read_ptr),
    .write         (write),
    .write_first   (fifo_head.first),
    .write_length  (packet_length)
);
