// Assertions of the equalizer, bound into every instance

module msh_equalizer_chk
  import msh_pkg::*;
  import msh_eq_pkg::*;
(
    input logic                     clk,
    input logic                     out_rst_n,
    input logic                     tvalid,
    input logic                     tready,
    input logic [  AXIS_DATA_W-1:0] tdata,
    input logic [  AXIS_USER_W-1:0] tuser,
    input logic                     tlast,
    input logic                     fifo_write,
    input logic                     fifo_write_last,
    input logic                     fifo_read,
    input logic [ FIFO_COUNT_W-1:0] fifo_count,
    input logic [QUEUE_COUNT_W-1:0] queue_count,
    input logic                     holding,
    // symbol framing of the FIFO
    input logic [    SYM_CNT_W-1:0] write_count,
    input logic                     fifo_emptied,
    input logic                     output_open
);

  // Beat left waiting at the last clock. The clock may be gated while out_rst_n is low, so the
  // disable of a pending attempt is never sampled; the asynchronous reset clears this instead.
  logic waiting_q;

  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      waiting_q <= 1'b0;
    end else begin
      waiting_q <= tvalid && !tready;
    end
  end

  // AXI4-Stream master
  a_tvalid_held :
  assert property (@(posedge clk) disable iff (!out_rst_n) waiting_q |-> tvalid);

  a_beat_stable :
  assert property (@(posedge clk) disable iff (!out_rst_n) waiting_q |-> $stable(
      tdata
  ) && $stable(
      tuser
  ) && $stable(
      tlast
  ));

  a_no_tvalid_in_reset :
  assert property (@(posedge clk) !out_rst_n |-> !tvalid);

  a_no_tvalid_while_held :
  assert property (@(posedge clk) disable iff (!out_rst_n) holding |-> !tvalid);

  // FIFO
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!out_rst_n) fifo_count <= FIFO_COUNT_W'(FIFO_DEPTH));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      fifo_write |-> fifo_count < FIFO_COUNT_W'(FIFO_DEPTH));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!out_rst_n) fifo_read |-> fifo_count != '0);

  // Only a beat with tlast may take the reserved entry
  a_reserve_kept :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      fifo_write && !fifo_write_last |-> fifo_count < FIFO_COUNT_W'(FIFO_DEPTH - 1));

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      queue_count <= QUEUE_COUNT_W'(QUEUE_DEPTH));

  // A closing beat carries nothing in tdata but its flag
  msh_axis_data_t beat;
  msh_axis_data_t beat_flag_only;

  always_comb begin
    beat = tdata;
    beat_flag_only = '0;
    beat_flag_only.truncated = 1'b1;
  end

  a_closing_beat_empty :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      tvalid && beat.truncated |-> tlast && (beat == beat_flag_only));

  // Symbol framing of the FIFO, also proven by formal-equalizer. The write stream is open from a
  // beat without tlast to the next beat with it, or until the FIFO is emptied.
  logic                 write_open_q;
  logic [SYM_CNT_W-1:0] open_count_q;

  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      write_open_q <= 1'b0;
      open_count_q <= '0;
    end else if (fifo_emptied) begin
      write_open_q <= 1'b0;
    end else if (fifo_write) begin
      write_open_q <= !fifo_write_last;
      open_count_q <= write_count;
    end
  end

  a_open_room :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      write_open_q |-> fifo_count < FIFO_COUNT_W'(FIFO_DEPTH));

  a_symbol_closed :
  assert property (@(posedge clk) disable iff (!out_rst_n)
      fifo_write && write_open_q |-> write_count == open_count_q);

  a_hold_closed :
  assert property (@(posedge clk) disable iff (!out_rst_n) holding |-> !output_open);

endmodule

bind msh_equalizer msh_equalizer_chk u_chk (
    .clk            (clk),
    .out_rst_n      (out_rst_n),
    .tvalid         (m_axis_tvalid),
    .tready         (m_axis_tready),
    .tdata          (m_axis_tdata),
    .tuser          (m_axis_tuser),
    .tlast          (m_axis_tlast),
    .fifo_write     (u_output.write_accept),
    .fifo_write_last(fifo_beat.last),
    .fifo_read      (u_output.read_issue),
    .fifo_count     (u_output.count_q),
    .queue_count    (u_output.queue_count_q),
    .holding        (u_output.state_q == u_output.OUT_HOLD),
    .write_count    (fifo_beat.user.count),
    .fifo_emptied   (u_output.soft_entry),
    .output_open    (u_output.open_q)
);
