// Shared sizes, widths and types of the traffic manager
package utm_pkg;

  // Block size
`ifdef UTM_SMALL
  localparam int unsigned NumCells = 16;
  localparam int unsigned NumQueues = 4;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned MaxLenBytes = 512;
`else
  localparam int unsigned NumCells = 2048;
  localparam int unsigned NumQueues = 64;
  localparam int unsigned NumClasses = 8;
  localparam int unsigned MaxLenBytes = 9216;
`endif
  localparam int unsigned MinLenBytes = 64;

  // Cell and beat geometry
  localparam int unsigned DataWidth = 128;
  localparam int unsigned BeatBytes = DataWidth / 8;
  localparam int unsigned BeatsPerCell = 8;
  localparam int unsigned CellBytes = BeatBytes * BeatsPerCell;

  // Port field widths, fixed whatever the block size
  localparam int unsigned PortQueueWidth = 6;
  localparam int unsigned PortClassWidth = 3;
  localparam int unsigned LenWidth = 14;
  localparam int unsigned InUserWidth = PortQueueWidth + PortClassWidth + LenWidth;
  localparam int unsigned OutUserWidth = PortQueueWidth + PortClassWidth;
  localparam int unsigned PauseWidth = 8;

  // Derived widths
  localparam int unsigned CellWidth = $clog2(NumCells);
  localparam int unsigned CountWidth = CellWidth + 1;
  localparam int unsigned QueueWidth = (NumQueues > 1) ? $clog2(NumQueues) : 1;
  localparam int unsigned ClassWidth = (NumClasses > 1) ? $clog2(NumClasses) : 1;
  localparam int unsigned BeatWidth = $clog2(BeatsPerCell);
  localparam int unsigned MaxPktCells = (MaxLenBytes + CellBytes - 1) / CellBytes;
  localparam int unsigned PktCellsWidth = $clog2(MaxPktCells + 1);
  localparam int unsigned MaxPktBeats = (MaxLenBytes + BeatBytes - 1) / BeatBytes;
  localparam int unsigned PktBeatsWidth = $clog2(MaxPktBeats + 1);
  localparam int unsigned DataAddrWidth = CellWidth + BeatWidth;
  localparam int unsigned KeepWidth = BeatBytes;

  // Scheduler and shaper fixed point
  localparam int unsigned RateFracBits = 16;
  localparam int unsigned RateWidth = 21;
  localparam int unsigned BurstWidth = 20;
  localparam int unsigned QuantumWidth = 16;
  localparam int unsigned OverheadWidth = 8;
  localparam int unsigned LookaheadWidth = 5;
  localparam int unsigned AlphaWidth = 4;
  localparam int unsigned AlphaMax = 9;
  localparam int unsigned AlphaUnity = 6;

  // Statistics
  localparam int unsigned StatWidth = 40;

  typedef logic [CellWidth-1:0] cell_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [QueueWidth-1:0] queue_t;
  typedef logic [ClassWidth-1:0] class_t;
  typedef logic [LenWidth-1:0] len_t;
  typedef logic [PktCellsWidth-1:0] pkt_cells_t;

  // Ingress-side configuration of one class
  typedef struct packed {
    logic lossless;
    logic pushout;
    logic [AlphaWidth-1:0] alpha;
    count_t reserve;
    count_t headroom;
    count_t xoff;
    count_t xon;
  } class_pool_cfg_t;

  // Egress-side configuration of one class
  typedef struct packed {
    logic strict;
    logic shaped;
    logic port_early;
    logic [QuantumWidth-1:0] quantum;
    logic [RateWidth-1:0] rate;
    logic [BurstWidth-1:0] burst;
  } class_sched_cfg_t;

  // Egress-side configuration of the port
  typedef struct packed {
    logic shaped;
    logic [RateWidth-1:0] rate;
    logic [BurstWidth-1:0] burst;
    logic [OverheadWidth-1:0] overhead;
    logic [LookaheadWidth-1:0] lookahead;
  } port_sched_cfg_t;

  // A packet handed from the queues to dequeue
  typedef struct packed {
    cell_t  first;
    cell_t  last;
    len_t   length;
    queue_t queue;
    class_t klass;
  } pkt_desc_t;

  // Cells occupied by a packet of the given length in bytes
  function automatic pkt_cells_t cells_of(len_t length);
    logic [LenWidth:0] rounded;
    rounded = {1'b0, length} + (LenWidth + 1)'(CellBytes - 1);
    return pkt_cells_t'(rounded >> $clog2(CellBytes));
  endfunction

  // Beats occupied by a packet of the given length in bytes
  function automatic logic [PktBeatsWidth-1:0] beats_of(len_t length);
    logic [LenWidth:0] rounded;
    rounded = {1'b0, length} + (LenWidth + 1)'(BeatBytes - 1);
    return PktBeatsWidth'(rounded >> $clog2(BeatBytes));
  endfunction

endpackage
