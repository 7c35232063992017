// Event counters, sticky interrupt status and the interrupt line
module msh_regfile_events
  import msh_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic       [   APB_ADDR_W-1:0] apb_addr,
    input  logic       [  EVENT_COUNT-1:0] apb_wdata,
    input  logic       [EVENT_COUNT/8-1:0] apb_strb,
    input  logic                           apb_write_commit,
    output logic                           decode_hit,
    output logic       [   APB_DATA_W-1:0] read_data,
    input  msh_event_t                     events,
    output logic                           irq
);

  localparam int COUNT_W = 16;
  localparam int COUNTER_INDEX_W = $clog2(EVENT_COUNT);
  localparam int COUNTER_SPAN_LOG2 = COUNTER_INDEX_W + 2;

  logic [    EVENT_COUNT-1:0][COUNT_W-1:0] count_q;
  logic [    EVENT_COUNT-1:0]              irq_status_q;
  logic [    EVENT_COUNT-1:0]              irq_enable_q;
  logic [    EVENT_COUNT-1:0]              irq_clear;
  logic [    EVENT_COUNT-1:0]              irq_status_d;
  logic [    EVENT_COUNT-1:0]              irq_enable_d;
  logic [    EVENT_COUNT-1:0]              strobe_mask;
  logic                                    counter_hit;
  logic [COUNTER_INDEX_W-1:0]              counter_index;
  logic                                    status_write;
  logic                                    enable_write;
  logic                                    irq_q;

  for (genvar b = 0; b < EVENT_COUNT / 8; b++) begin : g_strobe
    assign strobe_mask[8*b+:8] = {8{apb_strb[b]}};
  end

  // address decode
  assign counter_hit = apb_addr[APB_ADDR_W-1:COUNTER_SPAN_LOG2]
      == REG_COUNTER_BASE[APB_ADDR_W-1:COUNTER_SPAN_LOG2];
  assign counter_index = apb_addr[2+:COUNTER_INDEX_W];
  assign decode_hit = counter_hit || apb_addr == REG_IRQ_STATUS || apb_addr == REG_IRQ_ENABLE;

  always_comb begin
    read_data = '0;
    if (counter_hit) begin
      read_data[COUNT_W-1:0] = count_q[counter_index];
    end else if (apb_addr == REG_IRQ_STATUS) begin
      read_data[EVENT_COUNT-1:0] = irq_status_q;
    end else if (apb_addr == REG_IRQ_ENABLE) begin
      read_data[EVENT_COUNT-1:0] = irq_enable_q;
    end
  end

  // saturating counters, cleared by a write
  for (genvar i = 0; i < EVENT_COUNT; i++) begin : g_counter
    logic clear;

    assign clear = apb_write_commit && counter_hit && counter_index == COUNTER_INDEX_W'(i);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q[i] <= '0;
      end else if (clear) begin
        count_q[i] <= COUNT_W'(events[i]);
      end else if (events[i] && !(&count_q[i])) begin
        count_q[i] <= count_q[i] + 1'b1;
      end
    end
  end

  // interrupt status and enable
  assign status_write = apb_write_commit && apb_addr == REG_IRQ_STATUS;
  assign enable_write = apb_write_commit && apb_addr == REG_IRQ_ENABLE;
  assign irq_clear = status_write ? (apb_wdata & strobe_mask) : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | events;
  assign irq_enable_d = (irq_enable_q & ~strobe_mask) | (apb_wdata & strobe_mask);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (status_write || (|events)) begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (enable_write) begin
      irq_enable_q <= irq_enable_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

endmodule
