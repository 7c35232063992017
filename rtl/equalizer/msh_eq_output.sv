// Output FIFO and AXI4-Stream master, reset by the hardware reset only. Beats wait in a single-port
// RAM that gives writes priority, and reads fill a four-entry flop queue whose head is the presented
// beat. A soft reset or flush empties the RAM, lets the presented beat finish, closes an open symbol
// with a truncated beat and tells the framer, which drops the rest of the symbol it is writing.

module msh_eq_output
  import msh_pkg::*;
  import msh_eq_pkg::*;
(
    input  logic                        clk,
    input  logic                        out_rst_n,
    input  logic                        soft_reset,
    input  logic                        flush,
    input  logic                        write,
    input  eq_beat_t                    write_beat,
    input  logic                        framer_truncate,
    output logic     [FIFO_COUNT_W-1:0] count,
    output logic                        write_refused,
    output logic                        cut,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic     [ AXIS_DATA_W-1:0] m_axis_tdata,
    output logic     [ AXIS_USER_W-1:0] m_axis_tuser,
    output logic                        m_axis_tlast,
    output logic                        truncate,
    output logic                        busy
);

  typedef enum logic [1:0] {
    OUT_RUN,
    OUT_FINISH,
    OUT_CLOSE,
    OUT_HOLD
  } out_state_e;

  out_state_e                     state_q;
  logic       [  FIFO_ADDR_W-1:0] write_ptr_q;
  logic       [  FIFO_ADDR_W-1:0] read_ptr_q;
  logic       [ FIFO_COUNT_W-1:0] count_q;
  logic                           read_pending_q;
  eq_beat_t                       queue_q                 [QUEUE_DEPTH];
  logic       [QUEUE_COUNT_W-1:0] queue_count_q;
  logic                           open_q;
  // only the tags of the last beat sent are reused, for a closing beat
  /* verilator lint_off UNUSEDSIGNAL */
  eq_beat_t                       last_sent_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           write_accept;
  logic                           read_issue;
  logic                           pop;
  logic                           push;
  logic       [       BEAT_W-1:0] ram_rdata;
  eq_beat_t                       read_beat;
  eq_beat_t                       closing_beat;
  logic                           soft_entry;
  logic                           stop;
  logic                           open_next;
  logic       [QUEUE_COUNT_W-1:0] queue_after_pop;
  logic                           count_enable;
  logic                           read_pending_enable;
  logic                           close_issue;
  logic                           close_event;
  logic                           truncate_pending_q;
  logic                           truncate_pending_enable;

  // Writes that meet a flush or its closing steps are dropped with the FIFO
  assign stop = soft_reset || flush;
  assign write_accept = write && !stop && (state_q == OUT_RUN);
  assign read_issue = (state_q == OUT_RUN) && !stop && !write_accept && (count_q != '0)
      && (queue_count_q + QUEUE_COUNT_W'(read_pending_q) < QUEUE_COUNT_W'(QUEUE_DEPTH));
  assign pop = m_axis_tvalid && m_axis_tready;
  assign push = read_pending_q && (state_q == OUT_RUN) && !stop;
  assign soft_entry = (state_q == OUT_RUN) && stop;
  assign open_next = pop ? !queue_q[0].last : open_q;
  assign queue_after_pop = queue_count_q - QUEUE_COUNT_W'(pop);
  assign read_beat = ram_rdata;
  assign count_enable = write_accept != read_issue;
  assign read_pending_enable = read_pending_q != read_issue;
  assign write_refused = write && !write_accept;
  assign cut = soft_entry;

  always_comb begin
    closing_beat                = '0;
    closing_beat.last           = 1'b1;
    closing_beat.user           = last_sent_q.user;
    closing_beat.data.truncated = 1'b1;
    if (pop) begin
      closing_beat.user = queue_q[0].user;
    end
  end

  msh_ram_sp #(
      .DEPTH(FIFO_DEPTH),
      .WIDTH(BEAT_W)
  ) u_fifo (
      .clk  (clk),
      .en   (write_accept || read_issue),
      .we   (write_accept),
      .addr (write_accept ? write_ptr_q : read_ptr_q),
      .wdata(write_beat),
      .rdata(ram_rdata)
  );

  // RAM pointers
  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      count_q        <= '0;
      read_pending_q <= 1'b0;
    end else if (soft_entry) begin
      write_ptr_q    <= '0;
      read_ptr_q     <= '0;
      count_q        <= '0;
      read_pending_q <= 1'b0;
    end else begin
      if (read_pending_enable) begin
        read_pending_q <= read_issue;
      end
      if (write_accept) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (count_enable) begin
        count_q <= write_accept ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // Queue and stream state
  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      queue_count_q <= '0;
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        queue_q[entry] <= '0;
      end
      state_q     <= OUT_RUN;
      open_q      <= 1'b0;
      last_sent_q <= '0;
    end else begin
      if (pop) begin
        open_q      <= !queue_q[0].last;
        last_sent_q <= queue_q[0];
      end

      case (state_q)
        OUT_RUN: begin
          if (soft_entry) begin
            queue_count_q <= (queue_count_q != '0 && !pop) ? QUEUE_COUNT_W'(1) : '0;
            if (pop) begin
              queue_q[0] <= queue_q[1];
            end
            state_q <= OUT_FINISH;
          end else begin
            if (pop) begin
              for (int entry = 0; entry < QUEUE_DEPTH - 1; entry++) begin
                queue_q[entry] <= queue_q[entry+1];
              end
            end
            if (push) begin
              queue_q[queue_after_pop[QUEUE_COUNT_W-2:0]] <= read_beat;
            end
            queue_count_q <= queue_after_pop + QUEUE_COUNT_W'(push);
          end
        end
        OUT_FINISH: begin
          if (queue_after_pop == '0) begin
            if (open_next) begin
              queue_q[0]    <= closing_beat;
              queue_count_q <= QUEUE_COUNT_W'(1);
              state_q       <= OUT_CLOSE;
            end else begin
              queue_count_q <= '0;
              state_q       <= OUT_HOLD;
            end
          end
        end
        OUT_CLOSE: begin
          if (pop) begin
            queue_count_q <= '0;
            state_q       <= OUT_HOLD;
          end
        end
        OUT_HOLD: begin
          if (!soft_reset) begin
            state_q <= OUT_RUN;
          end
        end
      endcase
    end
  end

  assign m_axis_tvalid = (queue_count_q != '0);
  assign m_axis_tdata = AXIS_DATA_W'(queue_q[0].data);
  assign m_axis_tuser = queue_q[0].user;
  assign m_axis_tlast = queue_q[0].last;
  assign count = count_q;

  // A closing beat counts as a truncation. The framer's event wins a shared clock, and ours waits
  // in truncate_pending_q for a free one, which always comes before our next closing beat.
  assign close_issue = (state_q == OUT_FINISH) && (queue_after_pop == '0) && open_next;
  assign close_event = close_issue || truncate_pending_q;
  assign truncate = framer_truncate || close_event;
  assign truncate_pending_enable = truncate_pending_q != (close_event && framer_truncate);

  always_ff @(posedge clk or negedge out_rst_n) begin
    if (!out_rst_n) begin
      truncate_pending_q <= 1'b0;
    end else if (truncate_pending_enable) begin
      truncate_pending_q <= close_event && framer_truncate;
    end
  end

  // Idle once nothing is held, presented or owed; the hold state itself is idle
  assign busy = (count_q != '0) || (queue_count_q != '0) || read_pending_q || open_q
      || (state_q == OUT_FINISH) || (state_q == OUT_CLOSE);

endmodule
