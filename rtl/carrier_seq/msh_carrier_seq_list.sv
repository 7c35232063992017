// Ascending carrier list walker with a small prefetch queue

module msh_carrier_seq_list
  import msh_pkg::*;
#(
    parameter int ADDR_W = CP_MAP_ADDR_W
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 list_start,
    input  logic [   ADDR_W-1:0] list_base,
    input  logic [     ADDR_W:0] list_len,
    input  logic                 list_consume,
    output logic [CAR_IDX_W-1:0] list_head,
    output logic                 list_head_valid,
    output logic [   ADDR_W-1:0] list_map_addr,
    input  logic [CAR_IDX_W-1:0] map_list_data
);

  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = 2;

  logic [ADDR_W-1:0] fetch_addr_q;
  logic [ADDR_W:0] fetch_left_q;
  logic [MAP_READ_LATENCY-1:0] fetch_pending_q;
  logic [CAR_IDX_W-1:0] queue_q[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] queue_read_q;
  logic [QUEUE_PTR_W-1:0] queue_write_q;
  logic [QUEUE_PTR_W:0] queue_count_q;
  logic [QUEUE_PTR_W:0] inflight_count;
  logic fetch_issue;
  logic queue_push;
  logic queue_pop;

  // Requests in flight
  always_comb begin
    inflight_count = '0;
    for (int i = 0; i < MAP_READ_LATENCY; i++) begin
      inflight_count = inflight_count + (QUEUE_PTR_W + 1)'(fetch_pending_q[i]);
    end
  end

  assign fetch_issue = !list_start && (fetch_left_q != '0)
      && ((queue_count_q + inflight_count) < (QUEUE_PTR_W + 1)'(QUEUE_DEPTH));
  assign queue_push = !list_start && fetch_pending_q[MAP_READ_LATENCY-1];
  assign queue_pop = !list_start && list_consume && (queue_count_q != '0);

  assign list_map_addr = fetch_addr_q;
  assign list_head = queue_q[queue_read_q];
  assign list_head_valid = (queue_count_q != '0);

  // Fetch side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_addr_q <= '0;
      fetch_left_q <= '0;
      fetch_pending_q <= '0;
    end else if (list_start) begin
      fetch_addr_q <= list_base;
      fetch_left_q <= list_len;
      fetch_pending_q <= '0;
    end else begin
      fetch_pending_q <= MAP_READ_LATENCY'({fetch_pending_q, fetch_issue});
      if (fetch_issue) begin
        fetch_addr_q <= fetch_addr_q + 1'b1;
        fetch_left_q <= fetch_left_q - 1'b1;
      end
    end
  end

  // Prefetch queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else if (list_start) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_write_q <= queue_write_q + 1'b1;
      end
      if (queue_pop) begin
        queue_read_q <= queue_read_q + 1'b1;
      end
      if (queue_push && !queue_pop) begin
        queue_count_q <= queue_count_q + 1'b1;
      end else if (queue_pop && !queue_push) begin
        queue_count_q <= queue_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_q[queue_write_q] <= map_list_data;
    end
  end

endmodule
