// Front-end chip, link PHY and receiver mirror models

// Bursty hit source after Network Resource Allocation for Bursty ATM Traffic
// Sources, section 2.1: active and silent periods, each a mixture of two
// geometric distributions with balanced means fitted to a mean and a squared
// coefficient of variation, and one hit every spacing ticks while active.
class bw_erw_source;
  real mean_active;
  real cv2_active;
  real mean_silent;
  real cv2_silent;
  int unsigned spacing;

  protected real weight_active;
  protected real weight_silent;
  protected bit active;
  protected int unsigned remaining;
  protected int unsigned phase;

  function new(real mean_active, real cv2_active, real mean_silent, real cv2_silent,
               int unsigned spacing = 1);
    this.mean_active = mean_active;
    this.cv2_active = cv2_active;
    this.mean_silent = mean_silent;
    this.cv2_silent = cv2_silent;
    this.spacing = (spacing == 0) ? 1 : spacing;
    weight_active = mixture_weight(mean_active, cv2_active);
    weight_silent = mixture_weight(mean_silent, cv2_silent);
    active = tb_chance(occupancy() * this.spacing);
    remaining = 0;
  endfunction

  // Solve the first branch probability from the two moments
  static function real mixture_weight(real mean, real cv2);
    real denominator;
    real root;
    denominator = (cv2 + 1.0) * mean + 1.0;
    root = 1.0 - 2.0 * mean / denominator;
    if (root < 0.0) root = 0.0;
    return 0.5 * (1.0 + $sqrt(root));
  endfunction

  static function int unsigned draw_period(real mean, real weight);
    if (weight >= 1.0) return tb_geometric(mean);
    if (tb_chance(weight)) return tb_geometric(mean / (2.0 * weight));
    return tb_geometric(mean / (2.0 * (1.0 - weight)));
  endfunction

  // Mean hits per tick
  function real occupancy();
    if (mean_silent <= 0.0) return 1.0 / spacing;
    return mean_active / (spacing * (mean_active + mean_silent));
  endfunction

  // Advance one tick and tell whether a hit occurs in it
  virtual function bit step();
    bit hit;
    if (mean_silent <= 0.0) begin
      hit = (phase % spacing) == 0;
      phase++;
      return hit;
    end
    if (remaining == 0) begin
      active = !active;
      phase = 0;
      remaining = active ? draw_period(mean_active, weight_active) :
          draw_period(mean_silent, weight_silent);
    end
    hit = active && (phase % spacing) == 0;
    phase++;
    remaining--;
    return hit;
  endfunction
endclass

typedef enum {
  FE_ERR_NONE,
  FE_ERR_CRC,
  FE_ERR_COUNT,
  FE_ERR_STRAY,
  FE_ERR_BAD_TYPE,
  FE_ERR_HEADER_IN_FRAME,
  FE_ERR_TIMESTAMP,
  FE_ERR_ORDER,
  FE_ERR_EXTRA_HIT,
  FE_ERR_HEADER_AHEAD
} fe_error_e;

// One front-end chip and its PHY
class bw_fe_link;
  int unsigned link;
  bw_erw_source source;
  int unsigned latency;
  int unsigned jitter;
  int unsigned frame_timeout = 24;
  int unsigned idle_interval = 16;
  int unsigned burst_words = 24;
  real gap_chance = 0.05;
  real reserved_chance = 0.1;
  real error_chance = 0.0;
  fe_error_e error_kinds[$];

  bit running;
  bit silent;
  bit quiet;
  tb_time_t hits_from;

  // Drive the PHY at one word per tick sustained, keeping this many words queued
  bit full_rate;
  int unsigned full_rate_backlog = 20;

  // Silence from one local tick until another (0 for ever), as a front end that
  // loses power: the words it has not sent yet are lost
  tb_time_t silent_from;
  tb_time_t silent_until;
  bit silence_set;
  bit silenced;
  int unsigned silences;

  // Fall silent for good right after the trailer of the first frame built at or
  // after a local tick, optionally with that frame's header 4,096 ticks ahead
  tb_time_t last_frame_from;
  bit last_frame_armed;
  bit last_frame_header_ahead;
  bit ended;
  tb_time_t last_frame_time;

  // Queued words and the frame being collected
  tb_word_t words[$];
  protected tb_time_t open_time[$];
  protected bit [18:0] open_payload[$];
  protected tb_time_t last_time;
  protected bit have_last_time;
  protected longint unsigned last_release;
  protected int unsigned ticks_since_word;
  protected int unsigned preamble;
  protected int unsigned credit;
  protected tb_time_t now_tick;

  // Hold reaction: stop hits within hold_reaction ticks, and no sooner than
  // hold_reaction_min, or never when ignore_hold
  bit ignore_hold;
  int unsigned hold_reaction = 80;
  int unsigned hold_reaction_min = 1;
  bit hold_worst_case;
  int unsigned hits_per_tick = 1;
  int unsigned held_ticks;
  int unsigned hits_in_reaction;
  // Keep the hits made while held and send them once hold falls, a frame at a
  // time within the burst allowance, instead of losing them
  bit keep_held_hits;
  tb_time_t backlog_time[$];
  bit [18:0] backlog_payload[$];
  int unsigned backlog_peak;
  tb_time_t backlog_lag_peak;
  // Time the reaction by the last hit word sent rather than the last hit made,
  // so a queue of frames at the full word rate does not outlast hold_reaction
  bit hold_by_last_word;
  protected bit hold_pending;
  protected int unsigned hold_delay;
  protected bit held;
  protected bit hold_seen;

  // Send nothing before this cycle, while words and credit build up
  longint unsigned pause_until;

  // Hold words back until this many are queued and the credit covers them all,
  // then send them at one word per cycle, the largest burst of the Word format
  int unsigned burst_gather;
  protected int unsigned burst_left;

  // Statistics
  int unsigned frames_built;
  int unsigned errors_injected;
  int unsigned kind_count[fe_error_e];
  tb_time_t good_time[$];
  bit [18:0] good_payload[$];
  bit keep_good_hits;

  function new(int unsigned link);
    this.link = link;
    source = new(64.0, 1.0, 64.0, 1.0, 1);
    latency = 0;
    jitter = 0;
    credit = 0;
  endfunction

  // Begin sending: a preamble of idles for lock, then hits from the given time
  function void start(tb_time_t hits_from);
    this.hits_from = hits_from;
    running = 1'b1;
    quiet = 1'b0;
    preamble = 6;
    ticks_since_word = 0;
  endfunction

  function bit busy();
    return words.size() != 0 || open_time.size() != 0 || backlog_time.size() != 0;
  endfunction

  // Hits have stopped for a hold, though queued words may still go out
  function bit hits_held();
    return held;
  endfunction

  // Fall silent at local tick from_tick, and resume at until_tick unless it is 0
  function void silence(tb_time_t from_tick, tb_time_t until_tick = 0);
    silent_from = from_tick;
    silent_until = until_tick;
    silence_set = 1'b1;
  endfunction

  function void resume(tb_time_t at_tick);
    silent_until = at_tick;
  endfunction

  function void end_with_frame(tb_time_t from_tick, bit header_ahead = 0);
    last_frame_from = from_tick;
    last_frame_header_ahead = header_ahead;
    last_frame_armed = 1'b1;
  endfunction

  // Tell whether the link is silent in this tick, dropping what it held on the way in
  protected function bit silent_now(tb_time_t now);
    bit inside_silence;
    inside_silence = silence_set && now >= silent_from && (silent_until == 0 || now < silent_until);
    if (inside_silence && !silenced) begin
      silenced = 1'b1;
      silences++;
      words.delete();
      open_time.delete();
      open_payload.delete();
    end else if (!inside_silence && silenced) begin
      silenced = 1'b0;
      preamble = 6;
      ticks_since_word = 0;
    end
    return silenced;
  endfunction

  // Tell whether a hit is wanted in this tick
  protected function bit want_hit();
    if (full_rate) return words.size() < full_rate_backlog;
    return source.step();
  endfunction

  protected function bit [3:0] reserved_bits();
    return tb_chance(reserved_chance) ? 4'($urandom) : 4'h0;
  endfunction

  protected function void push_word(bit [31:0] data, bit ctrl, longint unsigned release_cycle);
    tb_word_t word;
    word.data = data;
    word.ctrl = ctrl;
    word.release_cycle = release_cycle;
    words.push_back(word);
    ticks_since_word = 0;
  endfunction

  protected function void note_time(tb_time_t value);
    if (!have_last_time || value > last_time) last_time = value;
    have_last_time = 1'b1;
  endfunction

  // Pick the error for the next frame
  protected function fe_error_e pick_error(int unsigned hit_count);
    fe_error_e kind;
    if (error_kinds.size() == 0 || !tb_chance(error_chance)) return FE_ERR_NONE;
    kind = error_kinds[$urandom_range(error_kinds.size()-1, 0)];
    if (kind == FE_ERR_ORDER && hit_count < 2) return FE_ERR_NONE;
    if (kind == FE_ERR_EXTRA_HIT && hit_count != 16) return FE_ERR_NONE;
    if (kind == FE_ERR_COUNT && hit_count == 0) return FE_ERR_NONE;
    return kind;
  endfunction

  // Build the collected hits into words
  protected function void close_frame(longint unsigned cycle);
    bit [31:0] header;
    bit [31:0] hit_words[$];
    bit [15:0] crc;
    bit [4:0] count;
    tb_time_t frame_time;
    longint unsigned release_cycle;
    fe_error_e kind;

    frame_time = open_time[0];
    kind = pick_error(open_time.size());
    if (last_frame_armed && now_tick >= last_frame_from) begin
      last_frame_armed = 1'b0;
      ended = 1'b1;
      last_frame_time = frame_time;
      if (last_frame_header_ahead) kind = FE_ERR_HEADER_AHEAD;
    end
    if (kind != FE_ERR_NONE) errors_injected++;
    if (kind_count.exists(kind)) kind_count[kind]++;
    else kind_count[kind] = 1;
    if (keep_good_hits && kind inside {FE_ERR_NONE, FE_ERR_STRAY, FE_ERR_BAD_TYPE,
                                       FE_ERR_HEADER_IN_FRAME}) begin
      foreach (open_time[i]) begin
        good_time.push_back(open_time[i]);
        good_payload.push_back(open_payload[i]);
      end
    end
    release_cycle = cycle + 15 * tb_range(0, jitter);
    if (release_cycle < last_release) release_cycle = last_release;
    last_release = release_cycle;

    // Form header and hit words
    header = {4'hA, reserved_bits(), frame_time[23:0]};
    if (kind == FE_ERR_TIMESTAMP) header[23:0] = frame_time[23:0] - 24'd70000;
    foreach (open_time[i]) begin
      bit [7:0] offset;
      offset = 8'(open_time[i] - frame_time);
      hit_words.push_back({offset, 1'b0, reserved_bits(), open_payload[i]});
    end
    if (kind == FE_ERR_ORDER) begin
      int last;
      last = hit_words.size() - 1;
      hit_words[last][31:24] = hit_words[last-1][31:24] - 8'd1;
      if (hit_words[last-1][31:24] == 0) begin
        hit_words[last-1][31:24] = 8'd1;
        hit_words[last][31:24]   = 8'd0;
      end
    end
    if (kind == FE_ERR_EXTRA_HIT) hit_words.push_back(hit_words[$]);

    // Compute trailer
    crc = tb_crc16_word(16'hFFFF, header);
    foreach (hit_words[i]) crc = tb_crc16_word(crc, hit_words[i]);
    count = 5'(open_time.size());
    if (kind == FE_ERR_CRC) crc = crc ^ 16'(tb_range(1, 16'hFFFF));
    if (kind == FE_ERR_COUNT) count = (count == 16) ? 5'd15 : count + 5'd1;

    // Move the header ahead after the CRC, as a bit flipped on the wire would
    if (kind == FE_ERR_HEADER_AHEAD) header[23:0] = header[23:0] + 24'd4096;

    // Queue the words, with any stray words ahead of the frame
    if (kind == FE_ERR_STRAY) push_word({8'd0, 5'd0, 19'($urandom)}, 1'b0, release_cycle);
    if (kind == FE_ERR_BAD_TYPE) push_word({4'h3, 4'h0, frame_time[23:0]}, 1'b1, release_cycle);
    if (kind == FE_ERR_HEADER_IN_FRAME) begin
      push_word(header, 1'b1, release_cycle);
      push_word({8'd0, 5'd0, 19'($urandom)}, 1'b0, release_cycle);
    end
    push_word(header, 1'b1, release_cycle);
    foreach (hit_words[i]) push_word(hit_words[i], 1'b0, release_cycle);
    push_word({4'hE, 3'(reserved_bits()), 4'h0, count, crc}, 1'b1, release_cycle);

    note_time(open_time[$]);
    frames_built++;
    open_time.delete();
    open_payload.delete();
  endfunction

  // Advance one tick of the front end
  function void tick(tb_time_t now, longint unsigned cycle, bit hold);
    tb_time_t fe_time;
    for (int i = 0; i < hits_per_tick && credit < burst_words; i++) credit++;
    now_tick = now;
    if (!running || silent || ended || silent_now(now)) return;
    ticks_since_word++;
    if (now < latency) return;
    fe_time = now - latency;

    // React to hold within 80 ticks, and resync with idles after it
    if (hold && !hold_seen && !ignore_hold) begin
      hold_seen = 1'b1;
      hold_pending = 1'b1;
      hold_delay = hold_worst_case ? hold_reaction - 1 :
          tb_range(hold_reaction_min - 1, hold_reaction - 1);
    end
    if (!hold && hold_seen) begin
      hold_seen = 1'b0;
      hold_pending = 1'b0;
      if (held) preamble = 4;
      held = 1'b0;
    end
    if (hold_pending) begin
      if (hold_delay == 0 || (hold_by_last_word && hold_delay <= queued_ticks())) begin
        held = 1'b1;
        hold_pending = 1'b0;
      end else hold_delay--;
    end

    if (held) held_ticks++;

    // Keep hits made while held, and those made behind the kept ones
    if (keep_held_hits && !quiet && fe_time >= hits_from && (held || backlog_time.size() != 0)) begin
      if (want_hit()) begin
        for (int i = 0; i < hits_per_tick; i++) begin
          backlog_time.push_back(fe_time);
          backlog_payload.push_back(19'($urandom));
        end
      end
      if (backlog_time.size() > backlog_peak) backlog_peak = backlog_time.size();
    end else if (preamble == 0 && !quiet && fe_time >= hits_from && want_hit() && !held) begin
      if (hold_seen) hits_in_reaction++;
      for (int i = 0; i < hits_per_tick; i++) begin
        if (open_time.size() == 16) close_frame(cycle);
        open_time.push_back(fe_time);
        open_payload.push_back(19'($urandom));
      end
    end

    // Send kept hits one frame at a time, so a renewed hold still stops them in time
    if (backlog_time.size() != 0) begin
      if (fe_time - backlog_time[0] > backlog_lag_peak) backlog_lag_peak = fe_time - backlog_time[0];
      if (!held && preamble == 0 && words.size() == 0 && open_time.size() == 0) begin
        while (backlog_time.size() != 0 && open_time.size() < 16 &&
               (open_time.size() == 0 || backlog_time[0] - open_time[0] < 200)) begin
          if (hold_seen) hits_in_reaction++;
          open_time.push_back(backlog_time.pop_front());
          open_payload.push_back(backlog_payload.pop_front());
        end
        close_frame(cycle);
      end
    end

    // Close the frame when full, old, held or quiet
    if (open_time.size() != 0 && (open_time.size() == 16 ||
        fe_time - open_time[0] >= frame_timeout || held || quiet)) begin
      close_frame(cycle);
    end

    // Send idles as heartbeats and as the lock preamble
    if (words.size() == 0 && (preamble != 0 || ticks_since_word >= idle_interval)) begin
      tb_time_t idle_time;
      idle_time = (open_time.size() != 0) ? open_time[0] : fe_time;
      if (open_time.size() == 0 && backlog_time.size() != 0) idle_time = backlog_time[0];
      if (have_last_time && last_time > idle_time) idle_time = last_time;
      push_word({4'h5, reserved_bits(), idle_time[23:0]}, 1'b1, cycle);
      note_time(idle_time);
      if (preamble != 0) preamble--;
    end
  endfunction

  // Lose lock with four words of an unknown type, then relock and send from a
  // clock the given ticks further behind, as a front end that resends after a
  // reset. The frame being collected is dropped, because its later times would
  // make the resent frames look like a timestamp regression.
  function void rewind(int unsigned ticks);
    for (int i = 0; i < 4; i++) push_word({4'h3, 4'h0, 24'h0}, 1'b1, last_release);
    open_time.delete();
    open_payload.delete();
    latency += ticks;
    have_last_time = 0;
    preamble = 6;
  endfunction

  // Ticks until the last queued hit word may leave at one word a tick, with a
  // frame's release delayed by up to its jitter. The open frame's trailer is
  // not a hit, so it may follow.
  protected function int unsigned queued_ticks();
    int unsigned pending;
    pending = words.size() + jitter;
    if (open_time.size() != 0) pending += open_time.size() + 1;
    return pending;
  endfunction

  // Offer one word to the PHY in this cycle
  function bit transmit(longint unsigned cycle, output tb_word_t word);
    if (words.size() == 0 || credit == 0 || cycle < pause_until) return 1'b0;

    // Start a gathered burst once every word of it may go
    if (burst_gather != 0) begin
      if (words.size() < burst_gather || credit < burst_gather ||
          words[burst_gather-1].release_cycle > cycle)
        return 1'b0;
      burst_left = burst_gather;
      burst_gather = 0;
    end

    if (words[0].release_cycle > cycle) return 1'b0;
    if (burst_left == 0 && tb_chance(gap_chance)) return 1'b0;
    if (burst_left != 0) burst_left--;
    word = words.pop_front();
    credit--;
    return 1'b1;
  endfunction
endclass

// Expected receiver behaviour, decoded from the words actually sent
class bw_rx_mirror;
  int unsigned link;
  bit locked;
  int unsigned good_run;
  int unsigned bad_run;
  bit in_frame;
  bit ignore_frame;
  bit discarding;
  bit frame_timestamp_error;
  tb_time_t frame_time;
  bit [15:0] frame_crc;
  int unsigned frame_count;
  int unsigned last_offset;
  tb_time_t pending_time[$];
  bit [18:0] pending_payload[$];
  tb_time_t last_accepted;
  bit have_accepted;

  // Expected counters
  int unsigned frames;
  int unsigned hits;
  int unsigned crc_errors;
  int unsigned framing_min;
  int unsigned framing_max;
  int unsigned lock_losses;
  int unsigned timestamp_errors;

  // Decoded output, taken by the owner after each word: hits, a time marker, and a
  // newest time for the link's age (a good trailer's last hit or header, or a marker)
  tb_time_t out_hit_time[$];
  bit [18:0] out_hit_payload[$];
  bit out_marker;
  tb_time_t out_marker_time;
  bit out_newest;
  tb_time_t out_newest_time;

  function new(int unsigned link);
    this.link = link;
    reset();
  endfunction

  function void reset();
    locked = 0;
    good_run = 0;
    bad_run = 0;
    in_frame = 0;
    ignore_frame = 0;
    discarding = 0;
    have_accepted = 0;
    pending_time.delete();
    pending_payload.delete();
    frames = 0;
    hits = 0;
    crc_errors = 0;
    framing_min = 0;
    framing_max = 0;
    lock_losses = 0;
    timestamp_errors = 0;
  endfunction

  static function tb_time_t extend(bit [23:0] timestamp, tb_time_t local_time,
                                   output longint difference);
    bit [23:0] delta;
    delta = timestamp - local_time[23:0];
    difference = longint'(signed'(delta));
    return tb_time_t'(longint'(local_time) + difference);
  endfunction

  protected function bit timestamp_bad(bit [23:0] timestamp, tb_time_t local_time,
                                       output tb_time_t value);
    longint difference;
    value = extend(timestamp, local_time, difference);
    if (difference > 4096 || difference < -65536) return 1'b1;
    return have_accepted && value < last_accepted;
  endfunction

  protected function void accept_time(tb_time_t value);
    if (!have_accepted || value > last_accepted) last_accepted = value;
    have_accepted = 1'b1;
  endfunction

  protected function void bad_event();
    bad_run++;
    if (bad_run >= 4) begin
      locked   = 0;
      good_run = 0;
      lock_losses++;
      in_frame   = 0;
      discarding = 0;
      have_accepted = 0;
    end
  endfunction

  protected function void framing_error();
    framing_min++;
    framing_max++;
    bad_event();
  endfunction

  protected function void drop_frame();
    in_frame = 0;
    pending_time.delete();
    pending_payload.delete();
  endfunction

  // Decode one word as the receiver must
  function void word(bit [31:0] data, bit ctrl, tb_time_t local_time);
    bit [3:0] kind;
    kind = data[31:28];
    out_hit_time.delete();
    out_hit_payload.delete();
    out_marker = 0;
    out_newest = 0;

    // Count control words towards lock
    if (!locked) begin
      if (ctrl && (kind == 4'hA || kind == 4'h5 || kind == 4'hE)) begin
        good_run++;
        if (good_run >= 4) begin
          locked = 1;
          bad_run = 0;
          in_frame = 0;
          discarding = 0;
          ignore_frame = (kind == 4'hA);
        end
      end else if (ctrl) good_run = 0;
      return;
    end

    // Skip the rest of a frame whose header came before lock
    if (ignore_frame) begin
      if (ctrl && kind == 4'hE) begin
        ignore_frame = 0;
        return;
      end
      if (!ctrl || kind == 4'h5) return;
      ignore_frame = 0;
    end

    // Finish a frame dropped for too many hits or a decreasing offset
    if (discarding) begin
      if (!ctrl || kind == 4'hE) begin
        framing_max++;
        if (ctrl) discarding = 0;
        return;
      end
      discarding = 0;
    end

    if (!ctrl) begin
      int unsigned offset;
      if (!in_frame) begin
        framing_error();
        return;
      end
      offset = data[31:24];
      frame_count++;
      if (frame_count > 16 || offset < last_offset) begin
        framing_error();
        drop_frame();
        discarding = 1;
        return;
      end
      last_offset = offset;
      frame_crc   = tb_crc16_word(frame_crc, data);
      pending_time.push_back(frame_time + offset);
      pending_payload.push_back(data[18:0]);
      return;
    end

    case (kind)
      4'hA: begin
        if (in_frame) begin
          framing_error();
          drop_frame();
        end
        in_frame = 1;
        frame_count = 0;
        last_offset = 0;
        frame_crc = tb_crc16_word(16'hFFFF, data);
        frame_timestamp_error = timestamp_bad(data[23:0], local_time, frame_time);
      end
      4'hE: begin
        if (!in_frame) begin
          framing_error();
          return;
        end
        if (frame_timestamp_error) begin
          timestamp_errors++;
          bad_event();
        end else if (data[20:16] != frame_count) framing_error();
        else if (data[15:0] != frame_crc) begin
          crc_errors++;
          bad_event();
        end else begin
          frames++;
          hits += frame_count;
          bad_run = 0;
          out_newest = 1;
          out_newest_time = (pending_time.size() != 0) ? pending_time[$] : frame_time;
          accept_time(frame_time);
          foreach (pending_time[i]) begin
            out_hit_time.push_back(pending_time[i]);
            out_hit_payload.push_back(pending_payload[i]);
            accept_time(pending_time[i]);
          end
        end
        drop_frame();
      end
      4'h5: begin
        tb_time_t value;

        // Drop an open frame, then take the idle as usual
        if (in_frame) begin
          framing_error();
          drop_frame();
          if (!locked) return;
        end
        if (timestamp_bad(data[23:0], local_time, value)) begin
          timestamp_errors++;
          bad_event();
        end else begin
          accept_time(value);
          bad_run = 0;
          out_marker = 1;
          out_marker_time = value;
          out_newest = 1;
          out_newest_time = value;
        end
      end
      default: begin
        if (in_frame) drop_frame();
        framing_error();
      end
    endcase
  endfunction
endclass
