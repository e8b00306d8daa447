// Testbench types, CRCs and random draws

typedef longint unsigned tb_time_t;

// Record layout of format 3: four header beats, four trailer beats
localparam bit [7:0] TbRecordFormat = 8'h03;
localparam int TbHeaderItems = 8;
localparam int TbTrailerItems = 8;

// Ways one link of a full-load run falls silent
typedef enum int {
  SILENCE_NONE,
  SILENCE_FROM_START,
  SILENCE_MID_RUN,
  SILENCE_LAGGING,
  SILENCE_AT_SLICE_END
} bw_silence_e;

// One transmitted link word
typedef struct {
  bit [31:0] data;
  bit ctrl;
  longint unsigned release_cycle;
} tb_word_t;

// One accepted hit, as the reference model keeps it
typedef struct {
  int unsigned link;
  tb_time_t tick_time;
  bit [18:0] payload;
  longint unsigned commit_cycle;
  int unsigned generation;
  int slice_index;
  bit found;
  bit start_either;
} tb_hit_t;

// Per-link counter snapshot read over APB
typedef struct {
  int unsigned placed;
  int unsigned stale;
  int unsigned masked;
  int unsigned truncated;
  int unsigned prerun;
  int unsigned timeouts;
  int unsigned frames;
  int unsigned hits;
  int unsigned crc_errors;
  int unsigned framing_errors;
  int unsigned lock_losses;
  int unsigned timestamp_errors;
  int unsigned overflows;
  bit locked;
} tb_link_stats_t;

// Staged parameter set
typedef struct {
  int unsigned slice_ticks;
  int unsigned window;
  bit [23:0] link_mask;
  bit mode;
  int unsigned trigger_before;
  int unsigned trigger_after;
  int unsigned uplinks;
  bit policy;
  int unsigned high;
  int unsigned low;
} tb_param_set_t;

function automatic tb_param_set_t tb_default_set();
  tb_param_set_t set;
  set.slice_ticks = 256;
  set.window = 8;
  set.link_mask = 24'hFF_FFFF;
  set.mode = 1'b0;
  set.trigger_before = 0;
  set.trigger_after = 0;
  set.uplinks = 4;
  set.policy = 1'b0;
  set.high = 6144;
  set.low = 4096;
  return set;
endfunction

// CRC-16, polynomial 0x1021, one 32-bit word MSB first
function automatic bit [15:0] tb_crc16_word(bit [15:0] crc, bit [31:0] word);
  for (int i = 31; i >= 0; i--) begin
    bit feedback;
    feedback = crc[15] ^ word[i];
    crc = {crc[14:0], 1'b0};
    if (feedback) crc = crc ^ 16'h1021;
  end
  return crc;
endfunction

function automatic bit [15:0] tb_crc16_byte(bit [15:0] crc, bit [7:0] value);
  for (int i = 7; i >= 0; i--) begin
    bit feedback;
    feedback = crc[15] ^ value[i];
    crc = {crc[14:0], 1'b0};
    if (feedback) crc = crc ^ 16'h1021;
  end
  return crc;
endfunction

// CRC-32, IEEE 802.3 reflected, one byte
function automatic bit [31:0] tb_crc32_byte(bit [31:0] crc, bit [7:0] value);
  crc = crc ^ {24'h0, value};
  for (int i = 0; i < 8; i++) begin
    if (crc[0]) crc = (crc >> 1) ^ 32'hEDB8_8320;
    else crc = crc >> 1;
  end
  return crc;
endfunction

function automatic bit [31:0] tb_crc32_items(const ref bit [31:0] items[$], input int count);
  bit [31:0] crc;
  crc = 32'hFFFF_FFFF;
  for (int i = 0; i < count; i++) begin
    for (int b = 0; b < 4; b++) crc = tb_crc32_byte(crc, items[i][8*b+:8]);
  end
  return ~crc;
endfunction

// Draw in [low, high]
function automatic int unsigned tb_range(int unsigned low, int unsigned high);
  if (high <= low) return low;
  return $urandom_range(high, low);
endfunction

// Draw in [0, 1)
function automatic real tb_uniform();
  return real'($urandom) / 4294967296.0;
endfunction

// Draw true with probability
function automatic bit tb_chance(real probability);
  return tb_uniform() < probability;
endfunction

// Geometric on 1, 2, ... with the given mean
function automatic int unsigned tb_geometric(real mean);
  real stay;
  real u;
  if (mean <= 1.0) return 1;
  stay = 1.0 - 1.0 / mean;
  u = tb_uniform();
  if (u <= 0.0) u = 1.0e-12;
  return 1 + int'($floor($ln(u) / $ln(stay)));
endfunction

// Serial-number comparison of 32-bit IDs
function automatic bit tb_id_after(bit [31:0] later, bit [31:0] earlier);
  bit [31:0] difference;
  difference = later - earlier;
  return difference != 0 && difference[31] == 1'b0;
endfunction
