// Output framing on the write side of the FIFO. One entry is kept free while a symbol is open, so
// a symbol that meets a full FIFO is closed with a truncated tlast beat and its rest dropped, and
// one that finds no room at all is dropped whole. When the output stage cuts the stream or refuses
// a write, we drop the rest of the open symbol up to the next symbol start.

module msh_eq_framer
  import msh_pkg::*;
  import msh_eq_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic                              in_start,
    input  logic                              in_end,
    input  eq_tag_t                           in_tag,
    input  msh_axis_data_t                    in_data,
    input  logic                              in_last,
    input  logic           [FIFO_COUNT_W-1:0] fifo_count,
    input  logic                              fifo_refused,
    input  logic                              fifo_cut,
    output logic                              fifo_write,
    output eq_beat_t                          fifo_beat,
    output logic                              truncate
);

  localparam logic [FIFO_COUNT_W-1:0] FULL = FIFO_COUNT_W'(FIFO_DEPTH);
  localparam logic [FIFO_COUNT_W-1:0] RESERVE = FIFO_COUNT_W'(FIFO_DEPTH - 1);

  logic    open_q;
  logic    dropping_q;
  logic    written_q;
  logic    truncate_q;
  // a closing beat carries no tag_valid, so frame_known of the open symbol is not read
  /* verilator lint_off UNUSEDSIGNAL */
  eq_tag_t tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    has_room;
  logic    has_reserve;
  logic    close_open;
  logic    discard;
  logic    drop_open;
  logic [FIFO_COUNT_W-1:0] count_pending;

  // The write issued last clock is not yet in the count
  assign count_pending = fifo_count + FIFO_COUNT_W'(fifo_write);
  assign has_room = count_pending < RESERVE;
  assign has_reserve = count_pending < FULL;

  // A cut symbol was closed by the output stage, or lay behind the presented beat, and is not
  // counted here. A refused write outside a cut is the first of a symbol that started while the
  // output stage was closing the stream, so that symbol is dropped whole and counted.
  assign discard = fifo_cut || fifo_refused;
  assign drop_open = discard && open_q && !dropping_q;

  // An end marker, or a new start, while a symbol is open without its tlast closes it
  assign close_open  = open_q && !dropping_q && (in_end || in_start) && written_q && has_reserve
      && !discard;

  // A closing beat refused at a cut is not counted
  assign truncate = truncate_q && !fifo_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q     <= 1'b0;
      dropping_q <= 1'b0;
      written_q  <= 1'b0;
      tag_q      <= '0;
      fifo_write <= 1'b0;
      fifo_beat  <= '0;
      truncate_q <= 1'b0;
    end else begin
      fifo_write <= 1'b0;
      truncate_q <= fifo_refused && !fifo_cut;
      if (close_open) begin
        fifo_write                  <= 1'b1;
        fifo_beat                   <= '0;
        fifo_beat.last              <= 1'b1;
        fifo_beat.data.truncated    <= 1'b1;
        fifo_beat.user.count        <= tag_q.count;
        fifo_beat.user.frame        <= tag_q.frame;
        fifo_beat.user.sym_in_frame <= tag_q.sym_in_frame;
        truncate_q                  <= 1'b1;
      end
      if (in_start) begin
        open_q     <= 1'b1;
        dropping_q <= 1'b0;
        written_q  <= 1'b0;
        tag_q      <= in_tag;
      end else if (in_end) begin
        open_q     <= 1'b0;
        dropping_q <= 1'b0;
      end else if (drop_open) begin
        dropping_q <= 1'b1;
      end else if (in_valid && open_q && !dropping_q) begin
        fifo_beat.data              <= in_data;
        fifo_beat.user.reserved     <= '0;
        fifo_beat.user.count        <= tag_q.count;
        fifo_beat.user.frame        <= tag_q.frame;
        fifo_beat.user.sym_in_frame <= tag_q.sym_in_frame;
        fifo_beat.last              <= in_last;
        if (has_room || (in_last && has_reserve)) begin
          fifo_write <= 1'b1;
          written_q  <= 1'b1;
          if (in_last) begin
            open_q <= 1'b0;
          end
        end else if (has_reserve) begin
          fifo_write               <= 1'b1;
          fifo_beat.data           <= '0;
          fifo_beat.data.truncated <= 1'b1;
          fifo_beat.last           <= 1'b1;
          dropping_q               <= 1'b1;
          truncate_q               <= 1'b1;
        end else begin
          dropping_q <= 1'b1;
          truncate_q <= 1'b1;
        end
      end
    end
  end

endmodule
