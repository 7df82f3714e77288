package pref_model_pkg;

  localparam int ENTRIES = 8;
  localparam int QUEUE_DEPTH = 4;
  localparam int MAX_DEGREE = 8;
  localparam int LAST_OFFSET = 63;

  typedef struct {
    bit valid;
    bit [35:0] region;
    int last;
    int stride;
    int confidence;
    bit prefetched;
    int last_prefetched;
    longint unsigned used;
  } entry_t;

  class pref_model;
    entry_t entries[ENTRIES];
    bit [47:0] queue[$];
    longint unsigned clock;
    int discarded;

    function new();
      clear();
    endfunction

    function void clear();
      foreach (entries[i]) entries[i] = '{default: 0};
      queue.delete();
      clock = 0;
      discarded = 0;
    endfunction

    function int lookup(bit [35:0] region);
      foreach (entries[i]) if (entries[i].valid && entries[i].region == region) return i;
      return -1;
    endfunction

    function int victim();
      int pick = 0;
      foreach (entries[i]) if (!entries[i].valid) return i;
      foreach (entries[i]) if (entries[i].used < entries[pick].used) pick = i;
      return pick;
    endfunction

    // lines issued by the table for one training access, in increasing k
    function void train(bit [47:0] addr, bit enable, int unsigned degree, ref bit [47:0] issued[$]);
      bit [35:0] region = addr[47:12];
      int offset = int'(addr[11:6]);
      int index;
      int delta;
      int count;

      issued.delete();
      if (!enable || degree == 0) return;
      count = degree > MAX_DEGREE ? MAX_DEGREE : int'(degree);
      clock++;

      // allocation
      index = lookup(region);
      if (index < 0) begin
        index = victim();
        entries[index] = '{valid: 1'b1, region: region, last: offset, stride: 0, confidence: 0,
                           prefetched: 1'b0, last_prefetched: 0, used: clock};
        return;
      end

      // delta and confidence
      entries[index].used = clock;
      delta = offset - entries[index].last;
      if (delta != 0) begin
        if (delta == entries[index].stride) begin
          if (entries[index].confidence < 3) entries[index].confidence++;
        end else begin
          entries[index].stride = delta;
          entries[index].confidence = 0;
          entries[index].prefetched = 1'b0;
        end
        entries[index].last = offset;
      end

      // candidates
      if (entries[index].confidence == 0) return;
      for (int k = 1; k <= count; k++) begin
        int target = offset + k * entries[index].stride;
        bit behind;
        if (target < 0 || target > LAST_OFFSET) continue;
        behind = entries[index].stride > 0 ? target <= entries[index].last_prefetched
                                           : target >= entries[index].last_prefetched;
        if (entries[index].prefetched && behind) continue;
        issued.push_back({region, target[5:0], 6'b0});
        entries[index].prefetched = 1'b1;
        entries[index].last_prefetched = target;
      end
    endfunction

    function void arrive(bit [47:0] line);
      if (queue.size() < QUEUE_DEPTH) queue.push_back(line);
      else discarded++;
    endfunction

    // head of the queue leaves, dropped when its bank is at or above the threshold
    function bit leave(bit [23:0] busy, bit [5:0] threshold, output bit [47:0] line);
      int bank;
      line = queue.pop_front();
      bank = int'(line[7:6]);
      return busy[6*bank+:6] >= threshold;
    endfunction
  endclass

endpackage
