// Reference model of cell ownership and queue lists for the queue manager testbench
package qmgr_tb_pkg;
  import utm_pkg::*;

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  // Same sequence in every simulator
  class Rng;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1 : seed;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function int range(int low, int high);
      return low + int'(below(int'(high - low + 1)));
    endfunction
  endclass

  class Packet;
    int    queue;
    cell_t first;
    cell_t last;
    len_t  length;
    cell_t cells[$];
  endclass

  typedef struct {
    int    pkt_count;
    int    cell_count;
    cell_t head;
    len_t  head_length;
    cell_t tail;
    len_t  tail_length;
  } queue_view_t;

  // Per-queue packet lists
  class QueueModel;
    Packet lists[NumQueues][$];

    function void clear();
      foreach (lists[q]) lists[q].delete();
    endfunction

    function int size(int q);
      return lists[q].size();
    endfunction

    function Packet head(int q);
      return lists[q][0];
    endfunction

    function Packet tail(int q);
      return lists[q][lists[q].size()-1];
    endfunction

    function void append(Packet p);
      lists[p.queue].push_back(p);
    endfunction

    function Packet take_head(int q);
      return lists[q].pop_front();
    endfunction

    function Packet take_tail(int q);
      return lists[q].pop_back();
    endfunction

    function queue_view_t view(int q);
      queue_view_t v;
      v.pkt_count  = lists[q].size();
      v.cell_count = 0;
      for (int i = 0; i < lists[q].size(); i++) v.cell_count += int'(cells_of(lists[q][i].length));
      v.head = '0;
      v.head_length = '0;
      v.tail = '0;
      v.tail_length = '0;
      if (v.pkt_count != 0) begin
        v.head = head(q).first;
        v.head_length = head(q).length;
        v.tail = tail(q).first;
        v.tail_length = tail(q).length;
      end
      return v;
    endfunction

    function int packets();
      int total = 0;
      foreach (lists[q]) total += lists[q].size();
      return total;
    endfunction
  endclass

  typedef enum {
    CellFree,
    CellWriting,
    CellQueued,
    CellReading,
    CellEvicted
  } cell_state_e;

  // Owner of every cell and the chain writes seen so far
  class CellModel;
    cell_state_e state[NumCells];
    int chain[NumCells];

    function void clear();
      foreach (state[c]) begin
        state[c] = CellFree;
        chain[c] = -1;
      end
    endfunction

    function int count(cell_state_e which);
      int total = 0;
      foreach (state[c]) if (state[c] == which) total++;
      return total;
    endfunction

    // Cells from first to last along the chain writes, at most limit of them
    function bit walk(cell_t first, cell_t last, int limit, ref cell_t cells[$]);
      int c = int'(first);
      cells.delete();
      repeat (limit) begin
        cells.push_back(cell_t'(c));
        if (c == int'(last)) return 1;
        c = chain[c];
        if (c < 0) return 0;
      end
      return 0;
    endfunction

    function void move(cell_t cells[$], cell_state_e from, cell_state_e to, string what);
      foreach (cells[i]) begin
        if (state[cells[i]] != from) begin
          fail(
              $sformatf(
              "%s: cell %0d is %s, expected %s", what, cells[i], state[cells[i]].name(), from.name()
              ));
        end
        state[cells[i]] = to;
      end
    endfunction
  endclass

  // Outcome expected from one accepted request
  class Expectation;
    int          queue;
    bit          accepted;
    bit          limited;
    Packet       pkt;
    queue_view_t view;
    int          age;
  endclass

endpackage
