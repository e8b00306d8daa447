// Hit router output buffer

module bw_hit_router_skid
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Credits, one taken by every cycle that may grant and given back by the outcome stage when
    // nothing of that cycle is pushed
    input  logic rtr_skid_credit_take,
    input  logic rtr_skid_credit_return,
    output logic skid_rtr_credit_available,

    // Outcome stage items
    input logic [RouterLanes-1:0] rtr_skid_push_valid,
    input rtr_item_t [RouterLanes-1:0] rtr_skid_push_item,

    // Page assembly
    output logic [RouterLanes-1:0] rtr_pa_valid,
    output rtr_item_t [RouterLanes-1:0] rtr_pa_item,
    input logic pa_rtr_ready,

    // A close token waits in the buffer behind the output register
    output logic skid_rtr_token_queued
);

  localparam int unsigned QueueEntries = SkidEntries - 1;
  localparam int unsigned IndexW = $clog2(QueueEntries);

  typedef struct packed {
    logic [RouterLanes-1:0] valid;
    rtr_item_t [RouterLanes-1:0] item;
  } skid_pair_t;

  skid_pair_t queue_q[QueueEntries];
  logic [IndexW-1:0] read_index_q;
  logic [IndexW-1:0] write_index_q;
  skid_count_t queue_count_q;
  skid_count_t queue_tokens_q;
  skid_count_t credits_q;

  logic [RouterLanes-1:0] out_valid_q;
  rtr_item_t [RouterLanes-1:0] out_item_q;

  logic push;
  logic out_fire;
  logic out_free;
  logic queue_empty;
  logic push_to_out;
  logic push_to_queue;
  logic queue_to_out;
  logic push_token;
  logic head_token;
  skid_pair_t head_pair;

  function automatic logic [IndexW-1:0] next_index(input logic [IndexW-1:0] index);
    return (index == IndexW'(QueueEntries - 1)) ? '0 : index + 1'b1;
  endfunction

  // Route pushes past the queue
  assign push = |rtr_skid_push_valid;
  assign out_fire = (|out_valid_q) && pa_rtr_ready;
  assign out_free = !(|out_valid_q) || pa_rtr_ready;
  assign queue_empty = queue_count_q == '0;
  assign push_to_out = push && queue_empty && out_free;
  assign push_to_queue = push && !push_to_out;
  assign queue_to_out = !queue_empty && out_free;

  // Select the queue head
  always_comb begin
    head_pair = queue_q[0];
    for (int index = 1; index < QueueEntries; index++) begin
      if (read_index_q == IndexW'(index)) begin
        head_pair = queue_q[index];
      end
    end
  end

  assign push_token = rtr_skid_push_valid[0] && rtr_skid_push_item[0].kind == RTR_CLOSE;
  assign head_token = head_pair.valid[0] && head_pair.item[0].kind == RTR_CLOSE;

  // Queue behind the output register
  always_ff @(posedge clk) begin
    for (int index = 0; index < QueueEntries; index++) begin
      if (push_to_queue && write_index_q == IndexW'(index)) begin
        queue_q[index].valid <= rtr_skid_push_valid;
        queue_q[index].item  <= rtr_skid_push_item;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_index_q   <= '0;
      write_index_q  <= '0;
      queue_count_q  <= '0;
      queue_tokens_q <= '0;
    end else begin
      if (queue_to_out) begin
        read_index_q <= next_index(read_index_q);
      end
      if (push_to_queue) begin
        write_index_q <= next_index(write_index_q);
      end
      if (push_to_queue != queue_to_out) begin
        queue_count_q <= push_to_queue ? queue_count_q + 1'b1 : queue_count_q - 1'b1;
      end
      if ((push_to_queue && push_token) != (queue_to_out && head_token)) begin
        queue_tokens_q <= (push_to_queue && push_token) ? queue_tokens_q + 1'b1 :
            queue_tokens_q - 1'b1;
      end
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= '0;
    end else if (out_free) begin
      out_valid_q <= queue_to_out ? head_pair.valid : (push_to_out ? rtr_skid_push_valid : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_to_out) begin
      out_item_q <= head_pair.item;
    end else if (push_to_out) begin
      out_item_q <= rtr_skid_push_item;
    end
  end

  // Count credits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= SkidCountW'(SkidEntries);
    end else if (rtr_skid_credit_take || rtr_skid_credit_return || out_fire) begin
      credits_q <= credits_q - SkidCountW'(rtr_skid_credit_take) +
          SkidCountW'(rtr_skid_credit_return) + SkidCountW'(out_fire);
    end
  end

  assign skid_rtr_credit_available = credits_q != '0;
  assign rtr_pa_valid = out_valid_q;
  assign rtr_pa_item = out_item_q;
  assign skid_rtr_token_queued = queue_tokens_q != '0;

endmodule
