// Types and pool arithmetic shared by the ghost models
package utm_ghost_pkg;
  import utm_pkg::*;

  // Where a packet is in its life
  typedef enum logic [2:0] {
    PktIdle,
    PktWriting,
    PktLinked,
    PktReading,
    PktReleased,
    PktEvicted
  } pkt_state_e;

  // Wide enough for sums of twice the largest count over every class
  localparam int unsigned PoolWidth = CountWidth + $clog2(NumClasses) + 3;
  typedef logic signed [PoolWidth-1:0] pool_t;

  // Wide enough for the queue progress bound with every quantum at one byte
  localparam int unsigned QueueWaitWidth = $clog2((MaxLenBytes + 1) * (NumQueues - 1) * 1024 + 2);
  typedef logic [QueueWaitWidth-1:0] queue_wait_t;

  function automatic pool_t max_pool(pool_t a, pool_t b);
    return (a > b) ? a : b;
  endfunction

  function automatic pool_t min_pool(pool_t a, pool_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic pool_t widen(count_t value);
    return pool_t'({1'b0, value});
  endfunction

  // Shared free space F
  function automatic pool_t shared_free(class_pool_cfg_t pool[NumClasses],
                                        count_t occupancy[NumClasses]);
    pool_t used;
    used = '0;
    for (int k = 0; k < NumClasses; k++) begin
      if (pool[k].lossless) begin
        used += max_pool(widen(occupancy[k]), widen(pool[k].reserve) + widen(pool[k].headroom));
      end else begin
        used += max_pool(widen(occupancy[k]), widen(pool[k].reserve));
      end
    end
    return pool_t'(NumCells) - used;
  endfunction

  // Evictable space E(c) for an arrival of class arrival
  function automatic pool_t evictable_space(class_pool_cfg_t pool[NumClasses],
                                            count_t occupancy[NumClasses],
                                            count_t in_flight[NumClasses], class_t arrival);
    pool_t total;
    total = '0;
    for (int k = 0; k < NumClasses; k++) begin
      if ((class_t'(k) < arrival) && !pool[k].lossless) begin
        total += max_pool('0, widen(occupancy[k]) - widen(pool[k].reserve)) -
            max_pool('0, widen(in_flight[k]) - widen(pool[k].reserve));
      end
    end
    return total;
  endfunction

  // Cells an arrival takes from the shared space, s
  function automatic pool_t shared_need(class_pool_cfg_t pool[NumClasses],
                                        count_t occupancy[NumClasses], class_t arrival,
                                        pkt_cells_t cells);
    pool_t need;
    pool_t reserve_left;
    need = pool_t'({1'b0, cells});
    reserve_left = max_pool('0, widen(pool[arrival].reserve) - widen(occupancy[arrival]));
    return need - min_pool(need, reserve_left);
  endfunction

endpackage
