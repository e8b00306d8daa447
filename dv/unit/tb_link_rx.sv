// Link receiver unit test

`timescale 1ns / 1ps

module tb_link_rx;
  import bw_pkg::*;

  localparam int FifoDepth = 128;
  localparam int MaxHits = 16;
  localparam int AheadTicks = 4096;
  localparam int BehindTicks = 65536;
  localparam int GoodWordsToLock = 4;
  localparam int BadEventsToUnlock = 4;
  localparam int TicksCycles = 15;
  localparam int DrainCycles = 12;
  localparam int JudgeCycles = 4;
  localparam int FillLevels[3] = '{126, 127, 128};
  localparam longint TimeMask = (64'd1 << 48) - 1;
  // A capture leaves the receiver nine cycles after its word, carrying the eight cycles the
  // tracker's age has already grown by then
  localparam int CaptureCycles = 9;
  localparam longint CaptureAgeOffset = 8;
  localparam longint AgeMax = (64'd1 << 32) - 1;

  typedef enum {
    FRAME_NONE,
    FRAME_IN,
    FRAME_DROPPED,
    FRAME_FULL
  } model_frame_e;

  typedef enum {
    READY_RANDOM,
    READY_LOW,
    READY_HIGH,
    READY_DIRECTED
  } ready_mode_e;

  // Words that follow the filled buffer in the full-level cases
  typedef enum {
    BURST_HITS,
    BURST_IDLES,
    BURST_IDLE_IN_FRAME,
    BURST_HEADER_IN_FRAME
  } burst_e;

  typedef enum {
    FAULT_NONE,
    FAULT_CRC,
    FAULT_COUNT,
    FAULT_STRAY_HIT,
    FAULT_HEADER_IN_FRAME,
    FAULT_UNKNOWN_IN_FRAME,
    FAULT_UNKNOWN_ALONE,
    FAULT_TOO_MANY_HITS,
    FAULT_DECREASING,
    FAULT_BACKWARDS,
    FAULT_AHEAD,
    FAULT_BEHIND,
    FAULT_TRAILER_ALONE,
    FAULT_IDLE_IN_FRAME
  } fault_e;

  typedef struct {
    bit ctrl;
    bit [31:0] data;
  } fe_word_t;

  // A word waiting for the cycle the receiver judges it
  typedef struct {
    bit ctrl;
    bit [31:0] data;
    longint local_now;
    longint due;
  } judge_word_t;

  // A newest-time capture the tracker should see
  typedef struct {
    longint due;
    longint age;
    longint word_time;
  } capture_t;

  // Counters kept by the model
  typedef struct {
    longint frames;
    longint hits;
    longint crc_errors;
    longint framing_errors;
    longint lock_losses;
    longint timestamp_errors;
    longint overflows;
  } model_counts_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic phy_rx_valid = 1'b0;
  logic [31:0] phy_rx_data = '0;
  logic phy_rx_ctrl = 1'b0;
  tick_time_t local_time = '0;
  logic rx_rtr_valid;
  logic rtr_rx_ready = 1'b0;
  rx_item_t rx_rtr_item;
  logic rx_wm_activity;
  logic rx_wm_capture;
  age_t rx_wm_age;
  logic st_rx_run_start = 1'b0;
  rx_events_t rx_mon_events;
  rx_counters_t rx_mon_counters;

  always #0.833 clk = ~clk;

  bw_link_rx dut (
      .clk(clk),
      .rst_n(rst_n),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_data(phy_rx_data),
      .phy_rx_ctrl(phy_rx_ctrl),
      .tbase_rx_local_time(local_time),
      .st_rx_run_start(st_rx_run_start),
      .rx_rtr_valid(rx_rtr_valid),
      .rtr_rx_ready(rtr_rx_ready),
      .rx_rtr_item(rx_rtr_item),
      .rx_wm_activity(rx_wm_activity),
      .rx_wm_capture(rx_wm_capture),
      .rx_wm_age(rx_wm_age),
      .rx_mon_events(rx_mon_events),
      .rx_mon_counters(rx_mon_counters)
  );

  int errors = 0;
  int checks = 0;
  string test_name;

  // Model state
  bit m_locked;
  int m_good_run;
  int m_bad_run;
  model_frame_e m_frame;
  longint m_frame_time;
  int m_last_offset;
  bit [15:0] m_crc;
  rx_item_t m_frame_items[$];
  longint m_accepted_time;
  bit m_accepted_valid;
  model_counts_t m_counts;
  rx_item_t expected_q[$];
  judge_word_t judge_q[$];
  int judge_delay = 0;
  bit m_newest_valid;
  longint m_newest_time;
  longint m_word_cycle;
  int m_full_hits;
  longint m_full_time;
  capture_t capture_q[$];
  longint m_captures;
  longint captures_seen = 0;

  // Testbench state
  ready_mode_e ready_mode = READY_RANDOM;
  int ready_percent = 60;
  bit ready_directed = 1'b0;
  longint cycle_count = 0;
  int hit_pop_cover[int];
  int idle_pop_cover[int];
  int rollback_pop_cover[int];
  int tick_phase = 0;
  longint gen_time = 0;
  longint words_sent = 0;
  longint activity_seen = 0;
  longint items_seen = 0;
  model_counts_t events_seen;

  // Report a failed check
  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic void check_equal(string name, longint actual, longint expected);
    checks++;
    if (actual != expected) begin
      fail($sformatf("%s is %0d, expected %0d", name, actual, expected));
    end
  endfunction

  // CRC-16/CCITT, one byte at a time, most significant bit first
  function automatic bit [15:0] crc16_byte(bit [15:0] crc, bit [7:0] value);
    crc = crc ^ {value, 8'h00};
    for (int i = 0; i < 8; i++) begin
      crc = crc[15] ? ((crc << 1) ^ 16'h1021) : (crc << 1);
    end
    return crc;
  endfunction

  function automatic bit [15:0] crc16_word(bit [15:0] crc, bit [31:0] word);
    for (int i = 3; i >= 0; i--) begin
      crc = crc16_byte(crc, word[8*i+:8]);
    end
    return crc;
  endfunction

  function automatic bit [15:0] crc16_frame(fe_word_t words[$]);
    bit [15:0] crc = 16'hFFFF;
    foreach (words[i]) crc = crc16_word(crc, words[i].data);
    return crc;
  endfunction

  // Extend a 24-bit timestamp to the 48-bit time nearest local time
  function automatic longint nearest_time(bit [23:0] timestamp, longint local_now,
                                          output longint diff);
    bit [23:0] raw = timestamp - local_now[23:0];
    diff = raw[23] ? longint'(raw) - (64'd1 << 24) : longint'(raw);
    return (local_now + diff) & TimeMask;
  endfunction

  // Model of the receiver, one PHY word at a time
  function automatic void model_reset();
    m_locked = 0;
    m_good_run = 0;
    m_bad_run = 0;
    m_frame = FRAME_NONE;
    m_frame_items.delete();
    m_accepted_valid = 0;
    m_counts = '{default: 0};
    expected_q.delete();
    judge_q.delete();
    m_newest_valid = 0;
    capture_q.delete();
    m_captures = 0;
  endfunction

  // A good idle or trailer offers its time. Only a time later than the newest of the run sets
  // the age, to 15 cycles per tick of lag behind the local time the word met.
  function automatic void model_capture(longint word_time, longint local_now);
    longint lag;
    longint age;
    if (m_newest_valid && word_time <= m_newest_time) return;
    m_newest_valid = 1;
    m_newest_time = word_time;
    lag = local_now - word_time;
    if (lag < 0) lag = 0;
    age = (lag >= (64'd1 << 32)) ? AgeMax : 15 * lag + CaptureAgeOffset;
    if (age > AgeMax) age = AgeMax;
    capture_q.push_back('{due: m_word_cycle + CaptureCycles, age: age, word_time: word_time});
    m_captures++;
  endfunction

  function automatic bit timestamp_error(bit [23:0] timestamp, longint local_now,
                                         output longint word_time);
    longint diff;
    word_time = nearest_time(timestamp, local_now, diff);
    if (diff > AheadTicks || diff < -BehindTicks) return 1;
    if (m_accepted_valid && word_time < m_accepted_time) return 1;
    return 0;
  endfunction

  function automatic void model_word(bit ctrl, bit [31:0] word, longint local_now);
    bit [3:0] kind = word[31:28];
    bit is_header = ctrl && kind == 4'hA;
    bit is_idle = ctrl && kind == 4'h5;
    bit is_trailer = ctrl && kind == 4'hE;
    bit is_unknown = ctrl && !is_header && !is_idle && !is_trailer;
    int bad = 0;
    bit good = 0;
    longint word_time;

    // Count good control words towards lock
    if (!m_locked) begin
      if (is_unknown) m_good_run = 0;
      else if (ctrl) begin
        m_good_run++;
        if (m_good_run == GoodWordsToLock) begin
          m_locked   = 1;
          m_good_run = 0;
          m_bad_run  = 0;
        end
      end
      if (is_header) m_frame = FRAME_DROPPED;
      if (is_idle || is_trailer) m_frame = FRAME_NONE;
      m_frame_items.delete();
      return;
    end

    if (is_header) begin
      if (m_frame == FRAME_IN) begin
        m_counts.framing_errors++;
        bad++;
      end
      m_frame_items.delete();
      if (timestamp_error(word[23:0], local_now, word_time)) begin
        m_counts.timestamp_errors++;
        bad++;
        m_frame = FRAME_DROPPED;
      end else begin
        m_frame = FRAME_IN;
        m_frame_time = word_time;
        m_last_offset = 0;
        m_crc = crc16_word(16'hFFFF, word);
      end
    end else if (is_idle) begin
      if (m_frame == FRAME_IN) begin
        m_counts.framing_errors++;
        bad++;
      end
      m_frame_items.delete();
      m_frame = FRAME_NONE;
      if (timestamp_error(word[23:0], local_now, word_time)) begin
        m_counts.timestamp_errors++;
        bad++;
      end else if (expected_q.size() >= FifoDepth) begin
        m_counts.overflows++;
      end else begin
        expected_q.push_back('{kind: ITEM_MARKER, tick_time: word_time, payload: '0});
        m_accepted_time = word_time;
        m_accepted_valid = 1;
        good = 1;
        model_capture(word_time, local_now);
      end
    end else if (is_trailer) begin
      if (m_frame == FRAME_NONE) begin
        m_counts.framing_errors++;
        bad++;
      end else if (m_frame == FRAME_IN) begin
        if (word[20:16] != m_frame_items.size()) begin
          m_counts.framing_errors++;
          bad++;
        end else if (word[15:0] != m_crc) begin
          m_counts.crc_errors++;
          bad++;
        end else begin
          m_counts.frames++;
          m_counts.hits += m_frame_items.size();
          m_accepted_time = m_frame_time;
          foreach (m_frame_items[i]) begin
            expected_q.push_back(m_frame_items[i]);
            m_accepted_time = m_frame_items[i].tick_time;
          end
          m_accepted_valid = 1;
          good = 1;
          model_capture(m_accepted_time, local_now);
        end
      end else if (m_frame == FRAME_FULL) begin
        if (word[20:16] == m_full_hits && word[15:0] == m_crc) model_capture(m_full_time, local_now);
      end
      m_frame_items.delete();
      m_frame = FRAME_NONE;
    end else if (is_unknown) begin
      m_counts.framing_errors++;
      bad++;
      m_frame_items.delete();
      m_frame = FRAME_DROPPED;
    end else if (m_frame == FRAME_NONE) begin
      m_counts.framing_errors++;
      bad++;
      m_frame = FRAME_DROPPED;
    end else if (m_frame == FRAME_IN) begin
      int offset = word[31:24];
      if (m_frame_items.size() == MaxHits || offset < m_last_offset) begin
        m_counts.framing_errors++;
        bad++;
        m_frame_items.delete();
        m_frame = FRAME_DROPPED;
      end else if (expected_q.size() + m_frame_items.size() >= FifoDepth) begin
        m_counts.overflows++;
        m_full_hits = m_frame_items.size() + 1;
        m_full_time = (m_frame_time + offset) & TimeMask;
        m_last_offset = offset;
        m_crc = crc16_word(m_crc, word);
        m_frame_items.delete();
        m_frame = FRAME_FULL;
      end else begin
        m_frame_items.push_back('{kind: ITEM_HIT, tick_time: (m_frame_time + offset) & TimeMask,
                                payload: word[18:0]});
        m_last_offset = offset;
        m_crc = crc16_word(m_crc, word);
      end
    end else if (m_frame == FRAME_FULL) begin
      int offset = word[31:24];

      // A frame dropped for a full buffer is followed silently to its trailer
      if (m_full_hits == MaxHits || offset < m_last_offset) begin
        m_frame = FRAME_DROPPED;
      end else begin
        m_full_hits++;
        m_full_time = (m_frame_time + offset) & TimeMask;
        m_last_offset = offset;
        m_crc = crc16_word(m_crc, word);
      end
    end

    // Lose lock after a run of bad events
    if (good) begin
      m_bad_run = 0;
    end else if (bad > 0) begin
      m_bad_run += bad;
      if (m_bad_run >= BadEventsToUnlock) begin
        m_locked   = 0;
        m_good_run = 0;
        m_bad_run  = 0;
        m_counts.lock_losses++;
        m_accepted_valid = 0;
        m_frame_items.delete();
        if (m_frame == FRAME_IN) m_frame = FRAME_DROPPED;
      end
    end
  endfunction

  // Judge the words whose decision cycle has come. With a delay the model sees the buffer as
  // the receiver does in the fourth cycle after a word, after the router's earlier takes.
  function automatic void judge_words();
    judge_word_t word;
    bit popping = rtr_rx_ready && expected_q.size() != 0;
    while (judge_q.size() != 0 && judge_q[0].due <= cycle_count) begin
      word = judge_q.pop_front();
      if (word.due != cycle_count) begin
        fail($sformatf("word 0x%08h judged %0d cycles late", word.data, cycle_count - word.due));
      end
      if (judge_delay != 0 && popping && m_locked) note_pop_cover(word.ctrl, word.data);
      m_word_cycle = word.due - judge_delay;
      model_word(word.ctrl, word.data, word.local_now);
    end
  endfunction

  // Note the fill level a word meets while the router takes an entry in the same cycle
  function automatic void count_level(ref int counts[int], input int level);
    counts[level] = counts.exists(level) ? counts[level] + 1 : 1;
  endfunction

  function automatic void note_pop_cover(bit ctrl, bit [31:0] data);
    int visible = expected_q.size();
    if (!ctrl && m_frame == FRAME_IN) count_level(hit_pop_cover, visible + m_frame_items.size());
    if (ctrl && data[31:28] == 4'h5) count_level(idle_pop_cover, visible);
    if (ctrl && data[31:28] inside {4'h5, 4'hA} && m_frame == FRAME_IN) begin
      count_level(rollback_pop_cover, visible);
    end
  endfunction

  // Drive one cycle, with or without a word
  task automatic step(bit valid, bit ctrl = 0, bit [31:0] data = '0);
    @(negedge clk);
    if (tick_phase == TicksCycles - 1) begin
      tick_phase = 0;
      local_time = (local_time + 1) & TimeMask;
    end else begin
      tick_phase++;
    end
    phy_rx_valid = valid;
    phy_rx_ctrl  = valid ? ctrl : 1'($urandom);
    phy_rx_data  = valid ? data : $urandom;
    unique case (ready_mode)
      READY_LOW:  rtr_rx_ready = 1'b0;
      READY_HIGH: rtr_rx_ready = 1'b1;
      READY_DIRECTED: rtr_rx_ready = ready_directed;
      default: begin
        rtr_rx_ready = ($urandom_range(0, 99) < ready_percent) || (expected_q.size() >= 8);
      end
    endcase
    if (valid && rst_n) begin
      words_sent++;
      judge_q.push_back('{ctrl: ctrl, data: data, local_now: local_time,
                          due: cycle_count + judge_delay});
    end
    judge_words();
  endtask

  task automatic gap(int cycles);
    repeat (cycles) step(0);
  endtask

  task automatic send(fe_word_t word, int gap_percent = 30);
    while ($urandom_range(0, 99) < gap_percent) step(0);
    step(1, word.ctrl, word.data);
  endtask

  task automatic send_all(fe_word_t words[$], int gap_percent = 30);
    foreach (words[i]) send(words[i], gap_percent);
  endtask

  task automatic send_range(fe_word_t words[$], int first, int last, int gap_percent = 30);
    for (int i = first; i <= last; i++) send(words[i], gap_percent);
  endtask

  task automatic set_local_time(longint value);
    @(negedge clk);
    local_time   = value & TimeMask;
    tick_phase   = 0;
    phy_rx_valid = 1'b0;
    judge_words();
  endtask

  // Word builders
  function automatic fe_word_t control_word(bit [3:0] kind, bit [23:0] field);
    return '{ctrl: 1'b1, data: {kind, 4'($urandom), field}};
  endfunction

  function automatic fe_word_t hit_word(int offset, bit [18:0] payload);
    return '{ctrl: 1'b0, data: {8'(offset), 5'($urandom), payload}};
  endfunction

  function automatic fe_word_t trailer_word(int count, bit [15:0] crc);
    return '{ctrl: 1'b1, data: {4'hE, 4'($urandom), 3'($urandom), 5'(count), crc}};
  endfunction

  function automatic fe_word_t idle_word(longint word_time);
    return control_word(4'h5, word_time[23:0]);
  endfunction

  function automatic fe_word_t unknown_word();
    bit [3:0] kind;
    do kind = 4'($urandom); while (kind == 4'hA || kind == 4'h5 || kind == 4'hE);
    return control_word(kind, 24'($urandom));
  endfunction

  // Build a frame: header, hits with rising offsets, trailer
  function automatic void build_frame(longint frame_time, int hit_count, output fe_word_t words[$],
                                      input int max_step = 4);
    int offset = 0;
    words.delete();
    words.push_back(control_word(4'hA, frame_time[23:0]));
    for (int i = 0; i < hit_count; i++) begin
      if (i > 0) offset += $urandom_range(0, max_step);
      if (offset > 255) offset = 255;
      words.push_back(hit_word(offset, 19'($urandom)));
    end
    words.push_back(trailer_word(hit_count, crc16_frame(words)));
  endfunction

  // Replace the trailer with one that matches the words ahead of it
  function automatic void retrailer(ref fe_word_t words[$]);
    bit [15:0] crc = 16'hFFFF;
    for (int i = 0; i < words.size() - 1; i++) crc = crc16_word(crc, words[i].data);
    words[words.size()-1] = trailer_word(words.size() - 2, crc);
  endfunction

  function automatic void build_ramp_frame(longint frame_time, int hit_count, int offset_step,
                                           output fe_word_t words[$]);
    words.delete();
    words.push_back(control_word(4'hA, frame_time[23:0]));
    for (int i = 0; i < hit_count; i++) words.push_back(hit_word(i * offset_step, 19'($urandom)));
    words.push_back(trailer_word(0, 16'h0));
    retrailer(words);
  endfunction

  function automatic longint frame_span(fe_word_t words[$]);
    longint last = 0;
    foreach (words[i]) if (!words[i].ctrl) last = words[i].data[31:24];
    return last;
  endfunction

  // Pick a plausible, non-decreasing time near local time
  function automatic longint next_time();
    longint near = longint'(local_time) - $urandom_range(0, 40);
    if (near > gen_time) gen_time = near;
    gen_time += $urandom_range(0, 3);
    return gen_time;
  endfunction

  // Send a frame with an optional fault
  task automatic send_frame(int hit_count, fault_e fault = FAULT_NONE, int gap_percent = 30);
    fe_word_t words[$];
    fe_word_t extra[$];
    longint frame_time = next_time();
    int position;

    // Keep the generator within the plausible window
    if (gen_time > longint'(local_time) + 2000) set_local_time(gen_time);

    unique case (fault)
      FAULT_AHEAD: frame_time = longint'(local_time) + AheadTicks + 1 + $urandom_range(0, 3000);
      FAULT_BEHIND: frame_time = longint'(local_time) - BehindTicks - 1 - $urandom_range(0, 3000);
      FAULT_BACKWARDS: frame_time = m_accepted_time - 1 - $urandom_range(0, 30);
      default: ;
    endcase
    build_frame(frame_time, hit_count, words);
    if (fault inside {FAULT_NONE, FAULT_CRC, FAULT_COUNT, FAULT_STRAY_HIT, FAULT_HEADER_IN_FRAME,
                      FAULT_UNKNOWN_IN_FRAME, FAULT_DECREASING, FAULT_IDLE_IN_FRAME}) begin
      gen_time = frame_time + frame_span(words);
    end

    unique case (fault)
      FAULT_CRC: begin
        position = $urandom_range(0, 15);
        words[words.size()-1].data[position] = !words[words.size()-1].data[position];
      end
      FAULT_COUNT: begin
        words[words.size()-1].data[20:16] = 5'(hit_count + ($urandom_range(0, 1) ? 1 : -1));
      end
      FAULT_STRAY_HIT: words.push_front(hit_word($urandom_range(0, 255), 19'($urandom)));
      FAULT_HEADER_IN_FRAME: begin
        build_frame(frame_time, $urandom_range(1, 6), extra);
        void'(extra.pop_back());
        words = {extra, words};
      end
      FAULT_UNKNOWN_IN_FRAME: begin
        position = $urandom_range(1, words.size() - 1);
        words.insert(position, unknown_word());
      end
      FAULT_UNKNOWN_ALONE: begin
        words.delete();
        words.push_back(unknown_word());
      end
      FAULT_TOO_MANY_HITS: begin
        build_frame(frame_time, MaxHits + 1, words);
      end
      FAULT_DECREASING: begin
        build_frame(frame_time, (hit_count < 2) ? 2 : hit_count, words, 20);
        position = $urandom_range(2, words.size() - 2);
        if (words[position-1].data[31:24] < 8'd5) words[position-1].data[31:24] = 8'd5;
        words[position].data[31:24] = words[position-1].data[31:24] - 8'd1 -
            8'($urandom_range(0, 3));
        retrailer(words);
      end
      FAULT_TRAILER_ALONE: begin
        words.delete();
        words.push_back(trailer_word($urandom_range(0, 16), 16'($urandom)));
      end
      FAULT_IDLE_IN_FRAME: begin
        position = $urandom_range(1, words.size() - 1);
        words.insert(position, idle_word(frame_time));
      end
      default: ;
    endcase
    send_all(words, gap_percent);
  endtask

  task automatic send_idle(int gap_percent = 30);
    longint idle_time = next_time();
    if (gen_time > longint'(local_time) + 2000) set_local_time(gen_time);
    send(idle_word(idle_time), gap_percent);
  endtask

  // Watch the outputs
  rx_item_t expected;

  always @(posedge clk) cycle_count++;

  // Compare newest-time captures, judged at the falling edge against the model's cycle
  always @(negedge clk) begin
    if (rst_n) begin
      if (rx_wm_capture) begin
        captures_seen++;
        checks++;
        if (capture_q.size() == 0 || capture_q[0].due != cycle_count) begin
          fail($sformatf("unexpected capture with age %0d", rx_wm_age));
        end else begin
          if (rx_wm_age !== 32'(capture_q[0].age)) begin
            fail($sformatf("capture of time 0x%012h has age %0d, expected %0d",
                           capture_q[0].word_time, rx_wm_age, capture_q[0].age));
          end
          void'(capture_q.pop_front());
        end
      end
      if (capture_q.size() != 0 && capture_q[0].due < cycle_count) begin
        fail($sformatf("capture of time 0x%012h missing", capture_q[0].word_time));
        void'(capture_q.pop_front());
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (rx_wm_activity) activity_seen++;
      if (rx_mon_events.crc_error) events_seen.crc_errors++;
      if (rx_mon_events.framing_error) events_seen.framing_errors++;
      if (rx_mon_events.lock_loss) events_seen.lock_losses++;
      if (rx_mon_events.timestamp_error) events_seen.timestamp_errors++;
      if (rx_mon_events.overflow) events_seen.overflows++;
      if (rx_rtr_valid && rtr_rx_ready) begin
        items_seen++;
        checks++;
        if (expected_q.size() == 0) begin
          fail($sformatf(
               "unexpected item kind %0d time 0x%012h payload 0x%05h",
               rx_rtr_item.kind,
               rx_rtr_item.tick_time,
               rx_rtr_item.payload
               ));
        end else begin
          expected = expected_q.pop_front();
          if (rx_rtr_item !== expected) begin
            fail($sformatf(
                 "item %0d is kind %0d time 0x%012h payload 0x%05h, expected kind %0d time 0x%012h payload 0x%05h",
                 items_seen,
                 rx_rtr_item.kind,
                 rx_rtr_item.tick_time,
                 rx_rtr_item.payload,
                 expected.kind,
                 expected.tick_time,
                 expected.payload
                 ));
          end
        end
      end
    end
  end

  // Compare counters, events and activity after the pipeline settles
  task automatic check_counters(string phase);
    gap(DrainCycles);
    check_equal({phase, ": frames"}, rx_mon_counters.frames, m_counts.frames & 32'hFFFF_FFFF);
    check_equal({phase, ": hits"}, rx_mon_counters.hits, m_counts.hits & 32'hFFFF_FFFF);
    check_equal({phase, ": crc_errors"}, rx_mon_counters.crc_errors,
                m_counts.crc_errors & 16'hFFFF);
    check_equal({phase, ": framing_errors"}, rx_mon_counters.framing_errors,
                m_counts.framing_errors & 16'hFFFF);
    check_equal({phase, ": lock_losses"}, rx_mon_counters.lock_losses,
                m_counts.lock_losses & 16'hFFFF);
    check_equal({phase, ": timestamp_errors"}, rx_mon_counters.timestamp_errors,
                m_counts.timestamp_errors & 16'hFFFF);
    check_equal({phase, ": overflows"}, rx_mon_counters.overflows, m_counts.overflows & 16'hFFFF);
    check_equal({phase, ": locked"}, rx_mon_counters.locked, m_locked);
    check_equal({phase, ": crc_error events"}, events_seen.crc_errors, m_counts.crc_errors);
    check_equal({phase, ": framing_error events"}, events_seen.framing_errors,
                m_counts.framing_errors);
    check_equal({phase, ": lock_loss events"}, events_seen.lock_losses, m_counts.lock_losses);
    check_equal({phase, ": timestamp_error events"}, events_seen.timestamp_errors,
                m_counts.timestamp_errors);
    check_equal({phase, ": overflow events"}, events_seen.overflows, m_counts.overflows);
    check_equal({phase, ": activity pulses"}, activity_seen, words_sent);
    $display(
        "[%0t] %s: frames %0d hits %0d crc %0d framing %0d lock_losses %0d timestamp %0d overflows %0d locked %0d",
        $time, phase, m_counts.frames, m_counts.hits, m_counts.crc_errors, m_counts.framing_errors,
        m_counts.lock_losses, m_counts.timestamp_errors, m_counts.overflows, m_locked);
  endtask

  // Let the router take every expected item
  task automatic drain(string phase);
    ready_mode_e saved = ready_mode;
    int guard = 0;

    // Let words in flight meet the back-pressure the model assumed
    gap(DrainCycles);
    ready_mode = READY_HIGH;
    while (expected_q.size() != 0 && guard < 1000) begin
      step(0);
      guard++;
    end
    if (expected_q.size() != 0) begin
      fail($sformatf("%s: %0d expected items never came out", phase, expected_q.size()));
    end
    ready_mode = saved;
    check_counters(phase);
  endtask

  // Check one counter step of the model against the rule it tests
  task automatic expect_step(string name, longint start_count, longint after, longint delta);
    check_equal({"model ", name, " step"}, after - start_count, delta);
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    phy_rx_valid = 1'b0;
    model_reset();
    events_seen = '{default: 0};
    activity_seen = 0;
    words_sent = 0;
    items_seen = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;

    // Wait out the unit's own reset stage
    repeat (bw_pkg::ResetStages) @(negedge clk);
  endtask

  // Pulse the run start with nothing in flight, which forgets the newest time
  task automatic run_start();
    gap(DrainCycles);
    @(negedge clk);
    st_rx_run_start = 1'b1;
    @(negedge clk);
    st_rx_run_start = 1'b0;
    m_newest_valid = 0;
  endtask

  // Send one word with no gap and check how many newest times the model took from it
  task automatic expect_captures(string name, fe_word_t words[$], longint delta);
    longint start_count = m_captures;
    send_all(words, 0);
    expect_step({"captures from ", name}, start_count, m_captures, delta);
  endtask

  // Which words set the newest time, and the age they carry
  task automatic newest_time_cases();
    fe_word_t words[$];
    fe_word_t one[$];
    longint start_count;
    longint overflow_count;
    longint crc_count;
    longint frame_time;

    $display("[%0t] newest-time captures", $time);
    ready_mode = READY_HIGH;
    set_local_time(48'h0000_0300_0000);
    gen_time = local_time - 200;
    run_start();
    repeat (BadEventsToUnlock) send(unknown_word(), 0);
    check_equal("lock lost before the captures", m_locked, 0);
    start_count = m_captures;
    acquire_lock();
    expect_step("captures while locking", start_count, m_captures, 0);

    // Good idle, good frame and a frame with no hits
    gen_time = longint'(local_time) - 300;
    one = '{idle_word(gen_time)};
    expect_captures("a good idle", one, 1);
    check_equal("age of an idle 300 ticks behind",
                capture_q[capture_q.size()-1].age >= 15 * 299 + CaptureAgeOffset, 1);
    build_frame(next_time(), 6, words);
    gen_time += frame_span(words);
    expect_captures("a good frame", words, 1);
    check_equal("time of a good frame", m_newest_time, gen_time);
    build_frame(next_time() + 1, 0, words);
    gen_time += 1;
    expect_captures("a frame with no hits", words, 1);
    check_equal("time of an empty frame", m_newest_time, gen_time);

    // Frames that fail their checks
    build_frame(next_time() + 2, 4, words);
    words[words.size()-1].data[3] = !words[words.size()-1].data[3];
    expect_captures("a CRC failure", words, 0);
    build_frame(next_time() + 2, 4, words);
    words[words.size()-1].data[20:16] = 5'd5;
    expect_captures("a count failure", words, 0);
    one = '{idle_word(next_time() + 2)};
    expect_captures("the idle that clears the bad run", one, 1);

    // Timestamp errors, then a time equal to the newest one
    build_frame(m_accepted_time - 20, 3, words);
    expect_captures("a frame behind the accepted time", words, 0);
    one = '{idle_word(m_accepted_time - 3)};
    expect_captures("an idle behind the accepted time", one, 0);
    one = '{idle_word(longint'(local_time) + AheadTicks + 50)};
    expect_captures("an implausible idle", one, 0);
    one = '{idle_word(m_newest_time)};
    expect_captures("an idle at the newest time", one, 0);
    check_equal("idle at the newest time accepted", m_accepted_time, m_newest_time);

    // A time ahead of local time carries no lag
    gen_time = longint'(local_time) + 100;
    one = '{idle_word(gen_time)};
    expect_captures("an idle ahead of local time", one, 1);
    check_equal("age of a time ahead", capture_q[capture_q.size()-1].age, CaptureAgeOffset);
    drain("newest-time checks");

    // A frame dropped only for a full buffer still counts, one with a bad CRC does not
    $display("[%0t] newest time of frames dropped for a full buffer", $time);
    ready_mode = READY_LOW;
    gap(DrainCycles);
    set_local_time(gen_time + 10);
    fill_frames(FifoDepth - 1, 0);
    overflow_count = m_counts.overflows;
    crc_count = m_counts.crc_errors;
    build_frame(next_time() + 1, 5, words);
    gen_time += 1 + frame_span(words);
    expect_captures("a good frame dropped for a full buffer", words, 1);
    expect_step("overflow of the dropped frame", overflow_count, m_counts.overflows, 1);
    check_equal("time of the dropped frame", m_newest_time, gen_time);
    build_frame(next_time() + 1, 5, words);
    words[words.size()-1].data[0] = !words[words.size()-1].data[0];
    expect_captures("a dropped frame with a bad CRC", words, 0);
    build_frame(next_time() + 1, 5, words);
    words[words.size()-1].data[20:16] = 5'd4;
    expect_captures("a dropped frame with a bad count", words, 0);
    build_frame(next_time() + 1, 5, words, 20);
    if (words[2].data[31:24] == 8'd0) words[2].data[31:24] = 8'd1;
    words[3].data[31:24] = 8'd0;
    retrailer(words);
    expect_captures("a dropped frame with a decreasing offset", words, 0);
    expect_step("dropped frames count no CRC error", crc_count, m_counts.crc_errors, 0);
    ready_mode = READY_RANDOM;
    drain("dropped frames");

    // After a lock loss the front end resends from 1,000 ticks back: accepted, but older
    $display("[%0t] resend after a lock loss", $time);
    ready_mode = READY_HIGH;
    repeat (BadEventsToUnlock) send(unknown_word(), 0);
    check_equal("lock lost", m_locked, 0);
    acquire_lock();
    frame_time = m_newest_time - 1000;
    build_frame(frame_time, 4, words);
    start_count = m_counts.frames;
    expect_captures("a resent frame behind the newest time", words, 0);
    expect_step("resent frame accepted", start_count, m_counts.frames, 1);
    build_frame(m_newest_time + 1, 2, words);
    gen_time = m_newest_time + 1 + frame_span(words);
    expect_captures("the first frame past the newest time", words, 1);

    // TIME reloads between header and trailer: a lag that fits, and one that saturates
    build_frame(next_time() + 1, 3, words);
    gen_time += 1 + frame_span(words);
    send_range(words, 0, 3, 0);
    set_local_time(local_time + 48'd100_000);
    one = '{words[4]};
    expect_captures("a trailer after a forward reload", one, 1);
    check_equal("age after a forward reload", capture_q[capture_q.size()-1].age,
                15 * (longint'(local_time) - gen_time) + CaptureAgeOffset);
    gen_time = local_time - 10;
    build_frame(next_time() + 1, 3, words);
    gen_time += 1 + frame_span(words);
    send_range(words, 0, 3, 0);
    set_local_time(local_time + (48'd1 << 30));
    one = '{words[4]};
    expect_captures("a trailer after a far reload", one, 1);
    check_equal("saturated age", capture_q[capture_q.size()-1].age, AgeMax);
    gen_time = local_time - 10;
    drain("reloads");

    // START forgets the newest time, so an older time counts again
    frame_time = m_newest_time - 500;
    run_start();
    build_frame(frame_time, 2, words);
    expect_captures("a frame after START", words, 1);
    gap(DrainCycles);
    check_equal("every capture left the receiver", capture_q.size(), 0);
    drain("START");
  endtask

  task automatic acquire_lock();
    repeat (GoodWordsToLock) send_idle(0);
    if (!m_locked) fail("model did not lock after good control words");
  endtask

  // Good frames until the bad-event run is cleared
  task automatic recover();
    if (!m_locked) acquire_lock();
    send_frame($urandom_range(0, MaxHits));
    send_idle();
  endtask

  task automatic random_traffic(int words, int fault_percent, int gap_percent);
    fault_e fault;
    longint start = words_sent;
    while (words_sent - start < words) begin
      int choice = $urandom_range(0, 99);
      if (choice < 15) begin
        send_idle(gap_percent);
      end else if (choice < 15 + fault_percent) begin
        fault = fault_e'($urandom_range(1, FAULT_IDLE_IN_FRAME));
        if (fault == FAULT_BACKWARDS && !m_accepted_valid) fault = FAULT_CRC;
        send_frame($urandom_range(0, MaxHits), fault, gap_percent);
      end else begin
        send_frame($urandom_range(0, MaxHits), FAULT_NONE, gap_percent);
      end
    end
  endtask

  // Directed faults, each followed by recovery
  function automatic longint error_count(string kind);
    unique case (kind)
      "crc": return m_counts.crc_errors;
      "framing": return m_counts.framing_errors;
      default: return m_counts.timestamp_errors;
    endcase
  endfunction

  task automatic directed_fault(fault_e fault, string name, string kind, longint delta,
                                longint frames_delta = 0);
    longint start_count = error_count(kind);
    longint frames_before = m_counts.frames;
    send_frame($urandom_range(2, 12), fault);
    expect_step(name, start_count, error_count(kind), delta);
    expect_step({name, " frames"}, frames_before, m_counts.frames, frames_delta);
    recover();
  endtask

  // Fill the buffer with committed frames of up to 16 hits
  task automatic fill_frames(int entries, int gap_percent = 30);
    int remaining = entries;
    while (remaining > 0) begin
      int hits = (remaining > MaxHits) ? MaxHits : remaining;
      send_frame(hits, FAULT_NONE, gap_percent);
      remaining -= hits;
    end
  endtask

  // Fill the buffer with committed frames ending in an idle
  task automatic fill_visible(int entries);
    int remaining = entries;
    while (remaining > 0) begin
      if (remaining > MaxHits) begin
        send_frame(MaxHits, FAULT_NONE, 0);
        remaining -= MaxHits;
      end else if (remaining > 1) begin
        send_frame(remaining - 1, FAULT_NONE, 0);
        remaining = 1;
      end else begin
        send_idle(0);
        remaining = 0;
      end
    end
  endtask

  // Fill the buffer to a level, send a burst back to back, and let the router take entries
  // in the cycles given relative to the cycle the first burst word is judged
  task automatic full_level_case(int level, burst_e burst, int open_hits, int pop_from, int pops);
    string name = $sformatf("level %0d, %s after %0d open hits, %0d pops from %0d", level,
                            burst.name(), open_hits, pops, pop_from);
    fe_word_t frame[$];
    fe_word_t words[$];
    fe_word_t next_frame[$];
    int steps;
    int pop_step;

    ready_mode = READY_DIRECTED;
    ready_directed = 1'b0;
    gap(DrainCycles);
    judge_delay = JudgeCycles;

    // Committed entries, then the open frame's uncommitted hits
    fill_visible(level - open_hits);
    if (burst != BURST_IDLES) begin
      build_frame(next_time(), open_hits + 4, frame, 1);
      gen_time += frame_span(frame);
      send_range(frame, 0, open_hits, 0);
    end
    gap(JudgeCycles);
    check_equal({name, ": fill level in model"}, expected_q.size() + m_frame_items.size(), level);

    // Build the burst
    unique case (burst)
      BURST_HITS: begin
        for (int i = open_hits + 1; i < frame.size(); i++) words.push_back(frame[i]);
        words.push_back(idle_word(next_time()));
      end
      BURST_IDLES: begin
        repeat (3) words.push_back(idle_word(next_time()));
      end
      BURST_IDLE_IN_FRAME: begin
        words.push_back(idle_word(next_time()));
        words.push_back(idle_word(next_time()));
      end
      default: begin
        build_frame(next_time(), 3, next_frame, 1);
        gen_time += frame_span(next_frame);
        words = next_frame;
      end
    endcase

    // Send it with the takes placed around the judging cycles
    steps = words.size();
    if (JudgeCycles + pop_from + pops > steps) steps = JudgeCycles + pop_from + pops;
    for (int i = 0; i < steps; i++) begin
      pop_step = i - JudgeCycles - pop_from;
      ready_directed = (pop_step >= 0 && pop_step < pops);
      if (i < words.size()) step(1, words[i].ctrl, words[i].data);
      else step(0);
    end
    ready_directed = 1'b0;
    gap(JudgeCycles);
    judge_delay = 0;

    check_counters(name);
    drain(name);
  endtask

  // Report a cover point of the full-level cases that was never reached
  task automatic check_pop_cover(string name, int counts[int], int level);
    checks++;
    if (!counts.exists(level)) begin
      fail($sformatf("no %s judged at %0d entries while the router took one", name, level));
    end else begin
      $display("[%0t] %s at %0d entries with a take: %0d", $time, name, level, counts[level]);
    end
  endtask

  initial begin
    longint start_count;
    longint base;
    longint silence_end;
    fe_word_t words[$];
    bit [15:0] check_crc;
    string check_text;

    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "tb_link_rx";

    // Check the testbench CRC against the CRC-16/CCITT check value
    check_text = "123456789";
    check_crc  = 16'hFFFF;
    for (int i = 0; i < check_text.len(); i++) check_crc = crc16_byte(check_crc, check_text[i]);
    check_equal("CRC-16 check value", check_crc, 16'h29B1);

    model_reset();
    events_seen = '{default: 0};
    local_time = 48'h0000_0010_0000;
    gen_time = local_time;
    $display("[%0t] reset", $time);
    apply_reset(5);
    gap(4);
    check_equal("valid after reset", rx_rtr_valid, 0);
    check_counters("after reset");

    // Lock needs four good control words
    $display("[%0t] lock acquisition", $time);
    ready_mode = READY_HIGH;
    repeat (GoodWordsToLock - 1) send_idle(0);
    send(unknown_word(), 0);
    repeat (GoodWordsToLock - 1) send_idle(0);
    check_counters("three good words after an unknown type");
    check_equal("model locked early", m_locked, 0);
    send_frame(5);
    check_equal("model locks on a header", m_locked, 1);
    send_frame(5);
    send_idle();
    drain("lock acquisition");
    check_equal("frames after lock", m_counts.frames, 1);

    // Clean traffic with back-pressure and gaps
    $display("[%0t] clean traffic", $time);
    ready_mode = READY_RANDOM;
    ready_percent = 50;
    random_traffic(3000, 0, 30);
    drain("clean traffic");
    ready_percent = 90;
    random_traffic(3000, 0, 0);
    drain("back-to-back traffic");

    // One of each fault
    $display("[%0t] directed faults", $time);
    ready_percent = 70;
    directed_fault(FAULT_CRC, "crc", "crc", 1);
    directed_fault(FAULT_COUNT, "count", "framing", 1);
    directed_fault(FAULT_STRAY_HIT, "stray hit", "framing", 1, 1);
    directed_fault(FAULT_HEADER_IN_FRAME, "header in frame", "framing", 1, 1);
    directed_fault(FAULT_UNKNOWN_IN_FRAME, "unknown in frame", "framing", 1);
    directed_fault(FAULT_UNKNOWN_ALONE, "unknown alone", "framing", 1);
    directed_fault(FAULT_TOO_MANY_HITS, "17 hits", "framing", 1);
    directed_fault(FAULT_DECREASING, "decreasing offsets", "framing", 1);
    directed_fault(FAULT_TRAILER_ALONE, "trailer alone", "framing", 1);
    directed_fault(FAULT_BACKWARDS, "backwards", "timestamp", 1);
    directed_fault(FAULT_AHEAD, "ahead", "timestamp", 1);
    // The idle ends the frame, so the word after it is out of frame too
    directed_fault(FAULT_IDLE_IN_FRAME, "idle in frame", "framing", 2);
    drain("directed faults");

    // Plausibility limits and a backwards idle
    $display("[%0t] plausibility limits", $time);
    set_local_time(local_time + 200000);
    gen_time = local_time;
    start_count = m_counts.timestamp_errors;
    send_frame(3, FAULT_BEHIND);
    expect_step("behind", start_count, m_counts.timestamp_errors, 1);
    base = local_time;
    build_frame(base - BehindTicks, 2, words);
    send_all(words);
    build_frame(base + AheadTicks, 2, words);
    send_all(words);
    gen_time = base + AheadTicks + 260;
    set_local_time(gen_time);
    send_idle();
    start_count = m_counts.timestamp_errors;
    send(idle_word(gen_time - 5));
    expect_step("backwards idle", start_count, m_counts.timestamp_errors, 1);
    recover();
    drain("plausibility limits");

    // Four bad events lose lock, then four good control words relock
    $display("[%0t] lock loss and relock", $time);
    start_count = m_counts.lock_losses;
    send_frame(4, FAULT_CRC);
    send_frame(4, FAULT_COUNT);
    send_frame(4, FAULT_AHEAD);
    check_equal("model locked after three bad events", m_locked, 1);
    send_frame(4, FAULT_DECREASING);
    expect_step("lock loss", start_count, m_counts.lock_losses, 1);
    check_counters("lock lost");
    start_count = m_counts.frames;
    send_frame(6);
    send_frame(6);
    expect_step("frames while relocking", start_count, m_counts.frames, 0);
    check_equal("model relocked", m_locked, 1);
    send_frame(6);
    expect_step("frames after relock", start_count, m_counts.frames, 1);
    drain("relock");

    // Lock loss forgets the last accepted time, so an earlier frame is good after relock
    send_frame(3, FAULT_AHEAD);
    send_frame(3, FAULT_AHEAD);
    send_frame(3, FAULT_CRC);
    send_frame(3, FAULT_COUNT);
    check_equal("model unlocked by bad frames", m_locked, 0);
    base = m_accepted_time;
    repeat (GoodWordsToLock) send(idle_word(base - 500), 0);
    check_equal("model relocked on idles", m_locked, 1);
    start_count = m_counts.frames;
    build_frame(base - 400, 4, words);
    send_all(words);
    expect_step("earlier frame after relock", start_count, m_counts.frames, 1);
    gen_time = base;

    // A marker sets the last accepted time too
    send_frame(3, FAULT_AHEAD);
    send_frame(3, FAULT_AHEAD);
    send_frame(3, FAULT_AHEAD);
    send_frame(3, FAULT_AHEAD);
    check_equal("model unlocked again", m_locked, 0);
    acquire_lock();
    send_idle();
    start_count = m_counts.timestamp_errors;
    send_frame(3, FAULT_BACKWARDS);
    expect_step("frame behind a marker", start_count, m_counts.timestamp_errors, 1);
    recover();
    send(hit_word(3, 19'h1), 0);
    send_frame(7, FAULT_STRAY_HIT);
    send_frame(7, FAULT_HEADER_IN_FRAME);
    send_frame(7, FAULT_AHEAD);
    send_frame(7);
    drain("lock loss and relock");

    // Fill the FIFO under back-pressure
    $display("[%0t] overflow", $time);
    ready_mode = READY_LOW;
    gap(DrainCycles);
    fill_frames(FifoDepth - 8);
    start_count = m_counts.overflows;
    send_frame(MaxHits);
    expect_step("frame overflow", start_count, m_counts.overflows, 1);
    send_frame(7);
    send_idle();
    check_equal("FIFO full in model", expected_q.size(), FifoDepth);
    start_count = m_counts.overflows;
    send_idle();
    expect_step("idle overflow", start_count, m_counts.overflows, 1);
    send_frame(1);
    expect_step("idle and hit overflows", start_count, m_counts.overflows, 2);
    check_counters("overflow");
    drain("overflow");
    recover();
    drain("after overflow");

    // An idle inside a frame finds room once the frame is rolled back
    ready_mode = READY_LOW;
    gap(DrainCycles);
    fill_frames(FifoDepth - MaxHits);
    build_frame(next_time(), MaxHits, words, 1);
    send_range(words, 0, MaxHits, 0);
    check_equal("FIFO full with a frame open", expected_q.size() + m_frame_items.size(), FifoDepth);
    gen_time += frame_span(words);
    start_count = m_counts.overflows;
    send(idle_word(next_time()), 0);
    expect_step("idle after rollback", start_count, m_counts.overflows, 0);
    check_equal("marker after rollback", expected_q[expected_q.size()-1].kind, ITEM_MARKER);
    drain("idle in a full frame");

    // Writes and takes in the same cycle at 126, 127 and 128 of 128 entries
    $display("[%0t] full levels", $time);
    recover();
    drain("before full levels");
    foreach (FillLevels[i]) begin
      for (int burst = BURST_HITS; burst <= BURST_HEADER_IN_FRAME; burst++) begin
        for (int open_hits = 0; open_hits <= 2; open_hits++) begin
          if (burst == BURST_IDLES && open_hits != 0) continue;
          for (int pop_from = -1; pop_from <= 3; pop_from++) begin
            full_level_case(FillLevels[i], burst_e'(burst), open_hits, pop_from, 1);
          end
          full_level_case(FillLevels[i], burst_e'(burst), open_hits, 0, 4);
        end
      end
    end
    foreach (FillLevels[i]) begin
      check_pop_cover("hit", hit_pop_cover, FillLevels[i]);
      check_pop_cover("idle", idle_pop_cover, FillLevels[i]);
      check_pop_cover("rollback", rollback_pop_cover, FillLevels[i]);
    end
    ready_mode = READY_LOW;

    // Local time crosses 2^24 while frames straddle the wrap
    $display("[%0t] timestamp wrap", $time);
    ready_mode = READY_RANDOM;
    set_local_time(48'h0000_00FF_FFF0);
    gen_time = local_time;
    recover();
    for (int i = 0; i < 20; i++) send_frame(MaxHits, FAULT_NONE, 0);
    drain("local time crossing 2^24");

    // Check wrap cases against the upper half the extension must pick
    ready_mode = READY_LOW;
    gap(DrainCycles);
    start_count = m_counts.frames;
    set_local_time(48'h1234_5700_0008);
    build_ramp_frame(48'h1234_56FF_FFF0, MaxHits, 4, words);
    send_all(words, 0);
    set_local_time(48'h1234_57FF_FFF0);
    build_frame(48'h1234_5800_0004, 5, words, 4);
    send_all(words, 0);
    set_local_time(48'h1234_58FF_FFF8);
    build_ramp_frame(48'h1234_58FF_FFF4, MaxHits, 3, words);
    send_all(words, 0);
    expect_step("frames across the wrap", start_count, m_counts.frames, 3);
    check_equal("items across the wrap", expected_q.size(), 2 * MaxHits + 5);
    for (int i = 0; i < expected_q.size(); i++) begin
      if (i == 0)
        check_equal("first hit behind the wrap", expected_q[i].tick_time[47:24], 24'h123456);
      if (i == MaxHits)
        check_equal("hit ahead of the wrap", expected_q[i].tick_time, 48'h1234_5800_0004);
      if (i > 0) begin
        checks++;
        if (expected_q[i].tick_time < expected_q[i-1].tick_time) begin
          fail($sformatf("model hit %0d goes back in time across the wrap", i));
        end
      end
    end
    check_equal("last hit past the wrap", expected_q[expected_q.size()-1].tick_time[47:24],
                24'h123459);
    gen_time   = 48'h1234_5900_0100;
    ready_mode = READY_RANDOM;
    drain("timestamp wrap");

    // Resume after 0.3 s of silence, far past half the 24-bit range
    $display("[%0t] long silence", $time);
    ready_mode = READY_LOW;
    gap(DrainCycles);
    start_count = m_counts.frames;
    set_local_time(local_time + 48'd12_000_000);
    silence_end = local_time - 48'd900;
    build_frame(silence_end, 5, words, 4);
    send_all(words, 0);
    expect_step("frame after long silence", start_count, m_counts.frames, 1);
    check_equal("items after long silence", expected_q.size(), 5);
    check_equal("first hit after long silence", expected_q[0].tick_time, silence_end);
    gen_time   = local_time;
    ready_mode = READY_RANDOM;
    drain("long silence");

    // Reset in the middle of a frame
    $display("[%0t] reset mid-frame", $time);
    set_local_time(48'h0000_0200_0000);
    gen_time = local_time;
    build_frame(next_time(), 12, words);
    send_range(words, 0, 6, 0);
    apply_reset(3);
    send_range(words, 7, words.size() - 1, 0);
    gap(DrainCycles);
    check_equal("valid after mid-frame reset", rx_rtr_valid, 0);
    check_counters("after mid-frame reset");
    acquire_lock();
    send_frame(8);
    send_idle();
    drain("relock after reset");

    newest_time_cases();

    // Random faults with lock losses
    $display("[%0t] random faults", $time);
    ready_mode = READY_RANDOM;
    ready_percent = 40;
    random_traffic(6000, 12, 20);
    drain("random faults");
    random_traffic(6000, 4, 5);
    drain("random faults, dense");

    // Back-pressure bursts against random traffic
    $display("[%0t] back-pressure bursts", $time);
    for (int burst = 0; burst < 6; burst++) begin
      ready_mode = READY_LOW;
      gap(DrainCycles);
      random_traffic(120, 5, 10);
      gap(DrainCycles);
      ready_mode = READY_RANDOM;
      drain($sformatf("back-pressure burst %0d", burst));
    end

    $display("[%0t] %0d items, %0d newest-time captures and %0d checks", $time, items_seen,
             captures_seen, checks);
    if (errors == 0 && checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED: %s with %0d errors", test_name, errors);
    end
    $finish;
  end

  // Stop a hung run
  initial begin
    #5ms;
    $fatal(1, "TEST FAILED: %s timed out", test_name);
  end

endmodule
