// Router classification model

package router_model_pkg;
  import bw_pkg::*;

  typedef enum int {
    CLASS_PLACED,
    CLASS_STALE,
    CLASS_MASKED,
    CLASS_TRUNCATED,
    CLASS_PRERUN,
    CLASS_WAIT
  } class_e;

  typedef struct {
    longint unsigned slice_id;
    slot_t slot;
    longint unsigned start;
    int unsigned ticks;
    link_mask_t link_mask;
    bit truncated;
  } model_slice_t;

  typedef struct {
    class_e outcome;
    slot_t slot;
    int unsigned tick;
  } class_result_t;

  function automatic drop_e class_to_drop(class_e outcome);
    case (outcome)
      CLASS_STALE: return DROP_STALE;
      CLASS_MASKED: return DROP_MASKED;
      CLASS_TRUNCATED: return DROP_TRUNCATED;
      CLASS_PRERUN: return DROP_PRERUN;
      default: return DROP_NONE;
    endcase
  endfunction

  // Open window as the specification defines it
  class router_window_model;
    model_slice_t open_slices[$];
    longint unsigned last_end;
    bit started;
    bit running;
    longint unsigned run_start;
    link_mask_t next_mask;

    // Start of the newest slice each link had an item placed in since the run started
    bit newest_valid[NumLinks];
    longint unsigned newest_start[NumLinks];

    function new();
      last_end  = 0;
      started   = 0;
      running   = 0;
      run_start = 0;
      next_mask = '0;
    endfunction

    function void start_run(longint unsigned start_time);
      started   = 1;
      running   = 1;
      run_start = start_time;
      if (open_slices.size() == 0) last_end = start_time;
      foreach (newest_valid[link]) newest_valid[link] = 0;
    endfunction

    function void stop_run();
      running = 0;
    endfunction

    function void open(model_slice_t slice);
      open_slices.push_back(slice);
      last_end = slice.start + slice.ticks;
    endfunction

    function model_slice_t close_oldest();
      return open_slices.pop_front();
    endfunction

    function link_mask_t union_mask();
      link_mask_t mask = '0;
      foreach (open_slices[index]) mask |= open_slices[index].link_mask;
      return mask;
    endfunction

    // Classify one item of a link at time tick_time, and note where a placed item went
    function class_result_t classify(longint unsigned tick_time, int link);
      class_result_t result;
      result.slot = '0;
      result.tick = 0;

      if (!started || tick_time < run_start) begin
        result.outcome = CLASS_PRERUN;
        return result;
      end

      // An item older than its link's newest slice is stale, so no chain is started twice
      if (newest_valid[link] && tick_time < newest_start[link]) begin
        result.outcome = CLASS_STALE;
        return result;
      end

      if (tick_time >= last_end) begin
        if (!running) result.outcome = CLASS_STALE;
        else if (next_mask[link] || union_mask() [link]) result.outcome = CLASS_WAIT;
        else result.outcome = CLASS_MASKED;
        return result;
      end

      if (open_slices.size() == 0 || tick_time < open_slices[0].start) begin
        result.outcome = CLASS_STALE;
        return result;
      end

      foreach (open_slices[index]) begin
        if (tick_time >= open_slices[index].start &&
            tick_time < open_slices[index].start + open_slices[index].ticks) begin
          result.slot = open_slices[index].slot;
          result.tick = int'(tick_time - open_slices[index].start);
          if (!open_slices[index].link_mask[link]) result.outcome = CLASS_MASKED;
          else if (open_slices[index].truncated) result.outcome = CLASS_TRUNCATED;
          else begin
            result.outcome = CLASS_PLACED;
            newest_valid[link] = 1;
            newest_start[link] = open_slices[index].start;
          end
          return result;
        end
      end

      // Slices are contiguous, so this is reached only when they are not
      result.outcome = CLASS_WAIT;
      return result;
    endfunction
  endclass

endpackage
