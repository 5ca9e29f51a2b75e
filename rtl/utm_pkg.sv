// Shared sizes, widths and types of the traffic manager
package utm_pkg;

  // Block size and the reset values of its pools
`ifdef UTM_SMALL
  localparam int unsigned NumCells = 16;
  localparam int unsigned NumQueues = 4;
  localparam int unsigned NumClasses = 2;
  localparam int unsigned MaxLenBytes = 512;
  localparam int unsigned ResetAudioReserve = 4;
  localparam int unsigned ResetAudioHeadroom = 4;
  localparam int unsigned ResetAudioXoff = 4;
  localparam int unsigned ResetAudioXon = 3;
  localparam int unsigned ResetDataReserve = 1;
`elsif UTM_LAYOUT
  localparam int unsigned NumCells = 128;
  localparam int unsigned NumQueues = 16;
  localparam int unsigned NumClasses = 8;
  localparam int unsigned MaxLenBytes = 2048;
  localparam int unsigned ResetAudioReserve = 32;
  localparam int unsigned ResetAudioHeadroom = 20;
  localparam int unsigned ResetAudioXoff = 32;
  localparam int unsigned ResetAudioXon = 28;
  localparam int unsigned ResetDataReserve = 2;
`else
  localparam int unsigned NumCells = 2048;
  localparam int unsigned NumQueues = 64;
  localparam int unsigned NumClasses = 8;
  localparam int unsigned MaxLenBytes = 9216;
  localparam int unsigned ResetAudioReserve = 512;
  localparam int unsigned ResetAudioHeadroom = 320;
  localparam int unsigned ResetAudioXoff = 512;
  localparam int unsigned ResetAudioXon = 448;
  localparam int unsigned ResetDataReserve = 32;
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

  // Signed figures of admission. O - R, F and F + E lie within one buffer
  // either way of zero, and the decision sums within two.
  typedef logic signed [CountWidth:0] space_t;
  typedef logic signed [CountWidth+1:0] sum_t;
  typedef logic signed [CountWidth:0] excess_t;
  typedef logic signed [CountWidth+1:0] headroom_t;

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

  // Reset profile of the port: audio on top, then network control and video
  // when there are classes for them, data below
  localparam int unsigned AudioClass = NumClasses - 1;
  localparam int unsigned ControlClass = NumClasses - 2;
  localparam int unsigned VideoClass = NumClasses - 3;
  localparam bit HasControlVideo = NumClasses > 2;
  localparam int unsigned QueuesPerClass = NumQueues / NumClasses;
  localparam int unsigned ResetQuantum = 2048;
  localparam int unsigned ResetRate = 'h100000;
  localparam int unsigned ResetClassBurst = 16384;
  localparam int unsigned ResetOverhead = 20;
  localparam int unsigned ResetLookahead = 4;

  // Reset values, shared by the active and the shadow copies
  function automatic class_t reset_queue_class(int unsigned q);
    return class_t'(q / QueuesPerClass);
  endfunction

  function automatic class_pool_cfg_t reset_pool(int unsigned k);
    class_pool_cfg_t value;
    value.lossless = k == AudioClass;
    value.pushout  = HasControlVideo && k == VideoClass;
    value.alpha    = AlphaWidth'(AlphaUnity);
    value.reserve  = count_t'(k == AudioClass ? ResetAudioReserve : ResetDataReserve);
    value.headroom = count_t'(k == AudioClass ? ResetAudioHeadroom : 0);
    value.xoff     = count_t'(k == AudioClass ? ResetAudioXoff : 0);
    value.xon      = count_t'(k == AudioClass ? ResetAudioXon : 0);
    return value;
  endfunction

  function automatic class_sched_cfg_t reset_class_sched(int unsigned k);
    class_sched_cfg_t value;
    value.strict     = k == AudioClass || (HasControlVideo && k == ControlClass);
    value.shaped     = 1'b0;
    value.port_early = k == AudioClass;
    value.quantum    = QuantumWidth'(ResetQuantum);
    value.rate       = RateWidth'(ResetRate);
    value.burst      = BurstWidth'(ResetClassBurst);
    return value;
  endfunction

  function automatic port_sched_cfg_t reset_port_sched();
    port_sched_cfg_t value;
    value.shaped    = 1'b0;
    value.rate      = RateWidth'(ResetRate);
    value.burst     = '0;
    value.overhead  = OverheadWidth'(ResetOverhead);
    value.lookahead = LookaheadWidth'(ResetLookahead);
    return value;
  endfunction

endpackage
