// Output FIFO and AXI4-Stream master, reset by the hardware reset only. Beats wait in a single-port
// RAM; writes take the port first and reads fill a four-entry flop queue whose head is the presented
// beat, so tdata never changes without a handshake. Writes come every other clock during a drain,
// which leaves reads only the other clocks, so the queue must be deep enough that a stall of the
// sink rarely costs a read slot. A soft reset empties the RAM, lets the
// presented beat finish, closes an open symbol with a truncated tlast beat and then holds tvalid
// low until the soft reset ends. A flush pulse does the same without the soft reset, so the
// stream runs again once the closing beat has gone.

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
    output logic     [FIFO_COUNT_W-1:0] count,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic     [ AXIS_DATA_W-1:0] m_axis_tdata,
    output logic     [ AXIS_USER_W-1:0] m_axis_tuser,
    output logic                        m_axis_tlast,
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
  eq_beat_t                       queue_q         [QUEUE_DEPTH];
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
      read_pending_q <= read_issue;
      if (write_accept) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_issue) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + FIFO_COUNT_W'(write_accept) - FIFO_COUNT_W'(read_issue);
    end
  end

  // Presented beat and the one behind it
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
        default: begin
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
  assign busy = (count_q != '0) || (queue_count_q != '0) || read_pending_q || (state_q != OUT_RUN);

endmodule
