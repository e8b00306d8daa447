// Timing-system model

// One TRIGGER message as the timing system sent it
typedef struct {
  tb_time_t trigger_time;
  longint unsigned cycle;
  tb_time_t local_time;
} tb_trigger_msg_t;

class bw_timing_model;
  virtual bw_timing_if tim;
  bw_clock_state clock;

  bit enabled;
  int unsigned time_interval = 64;

  // Random triggers: chance per tick, and how far behind local time they lie
  real trigger_chance = 0.0;
  int unsigned delay_min = 0;
  int unsigned delay_max = 100;

  // Triggers a test placed, each sent no earlier than its cycle
  protected tb_time_t scheduled_time[$];
  protected longint unsigned scheduled_cycle[$];

  protected tb_time_t last_trigger;
  protected bit have_last_trigger;
  int unsigned times_sent;
  tb_trigger_msg_t sent[$];

  function new(virtual bw_timing_if tim, bw_clock_state clock);
    this.tim = tim;
    this.clock = clock;
  endfunction

  // Restart the trigger order, as for a new run
  function void restart();
    have_last_trigger = 0;
    scheduled_time.delete();
    scheduled_cycle.delete();
  endfunction

  // Queue one trigger at a chosen time, sent at once or at the given cycle
  function void schedule(tb_time_t trigger_time, longint unsigned not_before = 0);
    tb_time_t latest;
    latest = have_last_trigger ? last_trigger : 0;
    if (scheduled_time.size() != 0) latest = scheduled_time[$];
    if (trigger_time < latest)
      bw_report::error($sformatf(
                       "timing model: trigger at %0h scheduled behind %0h", trigger_time, latest));
    scheduled_time.push_back(trigger_time);
    scheduled_cycle.push_back(not_before);
  endfunction

  function int unsigned queued();
    return scheduled_time.size();
  endfunction

  // Drive this cycle's message and report a trigger sent
  function bit step(output tb_trigger_msg_t message);
    bit send;
    bit slot;
    send = enabled && clock.guard == 0 && !clock.core_in_reset;

    // Send TIME on its grid, first in every tick it is due
    if (send && clock.phase == 0 && clock.now % time_interval == 0) begin
      tim.valid <= 1'b1;
      tim.kind <= 1'b0;
      tim.timestamp <= clock.now[23:0];
      times_sent++;
      return 0;
    end

    // Draw a random trigger once per tick
    if (send && clock.phase == 1 && tb_chance(trigger_chance)) begin
      tb_time_t value;
      value = clock.now - tb_time_t'(tb_range(delay_min, delay_max));
      if (have_last_trigger && value < last_trigger) value = last_trigger;
      if (scheduled_time.size() == 0) schedule(value, clock.cycle);
    end

    // Send the oldest queued trigger when it is due
    slot = send && scheduled_time.size() != 0 && scheduled_cycle[0] <= clock.cycle;
    if (slot) begin
      message.trigger_time = scheduled_time.pop_front();
      message.cycle = clock.cycle + 1;
      message.local_time = clock.now;
      void'(scheduled_cycle.pop_front());
      last_trigger = message.trigger_time;
      have_last_trigger = 1;
      tim.valid <= 1'b1;
      tim.kind <= 1'b1;
      tim.timestamp <= message.trigger_time[23:0];
      sent.push_back(message);
      return 1;
    end

    // Put random values on the lines while no message is present
    tim.valid <= 1'b0;
    tim.kind <= 1'($urandom);
    tim.timestamp <= 24'($urandom);
    return 0;
  endfunction
endclass
