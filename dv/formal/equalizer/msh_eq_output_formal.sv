// Formal harness of the equalizer's write-side framer and output FIFO. The carrier stream, the
// tags, tready, the flush and both resets are free, except that the core reset only falls with
// the soft reset, the hardware reset, or once a flush has drained the output, as in the receiver.

module msh_eq_output_formal
  import msh_pkg::*;
  import msh_eq_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           out_rst_n,
    input logic           soft_reset,
    input logic           flush,
    input logic           in_valid,
    input logic           in_start,
    input logic           in_end,
    input eq_tag_t        in_tag,
    input msh_axis_data_t in_data,
    input logic           in_last,
    input logic           m_axis_tready
);

  logic     [FIFO_COUNT_W-1:0] fifo_count;
  logic                        fifo_refused;
  logic                        fifo_cut;
  logic                        framer_truncate;
  logic                        fifo_write;
  eq_beat_t                    fifo_beat;
  logic                        truncate;
  logic                        m_axis_tvalid;
  logic     [ AXIS_DATA_W-1:0] m_axis_tdata;
  logic     [ AXIS_USER_W-1:0] m_axis_tuser;
  logic                        m_axis_tlast;
  logic                        busy;

  msh_eq_framer u_framer (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_start    (in_start),
      .in_end      (in_end),
      .in_tag      (in_tag),
      .in_data     (in_data),
      .in_last     (in_last),
      .fifo_count  (fifo_count),
      .fifo_refused(fifo_refused),
      .fifo_cut    (fifo_cut),
      .fifo_write  (fifo_write),
      .fifo_beat   (fifo_beat),
      .truncate    (framer_truncate)
  );

  msh_eq_output u_output (
      .clk            (clk),
      .out_rst_n      (out_rst_n),
      .soft_reset     (soft_reset),
      .flush          (flush),
      .write          (fifo_write),
      .write_beat     (fifo_beat),
      .framer_truncate(framer_truncate),
      .count          (fifo_count),
      .write_refused  (fifo_refused),
      .cut            (fifo_cut),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .m_axis_tlast   (m_axis_tlast),
      .truncate       (truncate),
      .busy           (busy)
  );

  // Hold state of the output, whose enum the frontend cannot reach through the hierarchy
  localparam logic [1:0] OUT_HOLD = 2'd3;

  // Reset in the first clock
  logic started_q = 1'b0;
  logic rst_n_q = 1'b0;
  logic flushed_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    rst_n_q   <= rst_n;
    if (flush) begin
      flushed_q <= 1'b1;
    end else if (u_output.write_accept) begin
      flushed_q <= 1'b0;
    end
  end

  // Environment
  always_comb begin
    if (!started_q) begin
      assume (!out_rst_n);
    end
    if (!out_rst_n || soft_reset) begin
      assume (!rst_n);
    end
    if (rst_n_q && !rst_n) begin
      assume (!out_rst_n || soft_reset || (flushed_q && !busy));
    end
  end

  // Write stream seen by the FIFO: open from a beat without tlast to the next beat with it. A
  // cut closes it at the output, and from the cut, or from a refused write, to the next symbol
  // start nothing may be written, so the open symbol's rest never follows its closing beat.
  logic                 write_open_q;
  logic [SYM_CNT_W-1:0] open_count_q;
  logic                 discard_q;

  // Truncation events made and not yet sent
  logic [          1:0] truncate_owed_q;

  always @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      truncate_owed_q <= '0;
    end else begin
      truncate_owed_q <= truncate_owed_q + 2'(u_output.close_issue) + 2'(framer_truncate)
          - 2'(truncate);
    end
  end

  always @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      discard_q <= 1'b0;
    end else if (in_start) begin
      discard_q <= 1'b0;
    end else if (fifo_cut || fifo_refused) begin
      discard_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      write_open_q <= 1'b0;
      open_count_q <= '0;
    end else if (u_output.soft_entry) begin
      write_open_q <= 1'b0;
    end else if (u_output.write_accept) begin
      write_open_q <= !fifo_beat.last;
      open_count_q <= fifo_beat.user.count;
    end
  end

  always @(posedge clk) begin
    if (out_rst_n) begin
      // An open symbol always leaves one entry free for its closing beat
      a_open_room : assert (!(write_open_q && fifo_count == FIFO_COUNT_W'(FIFO_DEPTH)));

      // Only a beat with tlast takes the last free entry
      a_reserve_kept :
      assert (!(u_output.write_accept && !fifo_beat.last
          && fifo_count >= FIFO_COUNT_W'(FIFO_DEPTH - 1)));

      // An open symbol's beats are never followed by another symbol's
      a_symbol_closed :
      assert (!(u_output.write_accept && write_open_q && fifo_beat.user.count != open_count_q));

      // The rest of a cut symbol, and a symbol that met a refused write, are dropped
      a_cut_rest_dropped : assert (!(discard_q && u_output.write_accept));

      // The output's truncation event is never lost behind a pending one, and every event of
      // the framer and the output is sent exactly once
      a_truncate_kept : assert (!(u_output.close_issue && u_output.truncate_pending_q));
      a_truncate_counted : assert (truncate_owed_q == {1'b0, u_output.truncate_pending_q});

      // The output holds only after the stream is closed
      a_hold_closed : assert (!(u_output.state_q == OUT_HOLD && u_output.open_q));
    end
  end

endmodule
