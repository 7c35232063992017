// Receiver state machine of the tracking unit, with its watchdog, the lock-loss and warm-path
// decisions and the event pulses. A cold start runs ACQUIRE, SET and SEARCH into TRACK, and a warm
// wake runs WARM_CHECK and VERIFY into TRACK. A failure in any of them, or a lost lock, restarts
// the acquisition, and a dropped run bit returns to IDLE.

module msh_sync_track_state
  import msh_pkg::*;
#(
    parameter int WATCHDOG_LOG2 = 22,
    parameter int SEARCH_SYMBOL_LIMIT = 8
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             run,
    input  logic          [             3:0] cfg_search_retries,
    input  logic                             pwr_track_warm_start,
    input  logic                             acq_track_done,
    input  logic                             acq_track_fail,
    input  logic                             win_all_boundary,
    input  logic                             tps_track_sync_loss,
    input  logic                             warm_answer,
    input  logic                             search_done,
    input  logic                             search_success,
    input  logic signed   [INT_OFFSET_W-1:0] search_offset,
    input  logic signed   [INT_OFFSET_W-1:0] verify_offset,
    input  logic                             loop_lock_loss,
    output msh_rx_state_e                    state,
    output logic                             restart,
    output logic                             watchdog_expired,
    output logic                             acquire_done,
    output logic                             search_state,
    output logic                             search_finished,
    output logic                             search_start,
    output logic                             search_clear,
    output logic                             lock_lost,
    output logic                             warm_accept,
    output logic                             warm_fail,
    output msh_event_t                       track_reg_events
);

  msh_rx_state_e state_q;
  logic restart_q;
  logic [WATCHDOG_LOG2:0] watchdog_q;
  logic [3:0] search_failures_q;
  logic [3:0] search_symbols_q;
  logic search_done_q;
  logic acquire_fail;
  logic search_exhausted;
  logic search_stalled;
  logic set_timeout;
  logic verify_pass;

  assign state = state_q;
  assign restart = restart_q;
  assign search_finished = search_done_q;

  assign watchdog_expired = watchdog_q[WATCHDOG_LOG2];
  assign acquire_done = (state_q == RX_ACQUIRE) && !restart_q && acq_track_done;
  assign acquire_fail = (state_q == RX_ACQUIRE) && !restart_q && !acq_track_done
      && (acq_track_fail || watchdog_expired);
  assign search_state = (state_q == RX_SEARCH) || (state_q == RX_VERIFY);

  // A result taken in the clock of the last boundary wins over the stall, and a stall drops the
  // result that the search gives in its own clock, so either way one branch alone is taken
  assign search_stalled = search_state && win_all_boundary && !search_done_q
      && (search_symbols_q == 4'(SEARCH_SYMBOL_LIMIT - 1));
  assign search_exhausted = (search_failures_q >= cfg_search_retries);
  assign set_timeout = (state_q == RX_SET) && !win_all_boundary && watchdog_expired;
  assign lock_lost = (state_q == RX_TRACK) && (loop_lock_loss || tps_track_sync_loss);

  // Warm path decisions: the check passed in its gate, and the search datapath found the retained
  // offset again
  assign warm_accept = (state_q == RX_WARM_CHECK) && warm_answer;
  assign verify_pass = search_success && (search_offset == verify_offset);
  // An answer in the clock the watchdog expires is taken, as in acquisition
  assign warm_fail = run && (((state_q == RX_WARM_CHECK) && !warm_answer
      && (acq_track_fail || (watchdog_expired && !acq_track_done)))
      || ((state_q == RX_VERIFY) && ((search_done_q && !verify_pass) || search_stalled)));

  // Receiver state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= RX_IDLE;
      restart_q <= 1'b0;
      search_failures_q <= '0;
      search_symbols_q <= '0;
    end else if (!run) begin
      state_q   <= RX_IDLE;
      restart_q <= 1'b0;
    end else begin
      restart_q <= 1'b0;
      case (state_q)
        RX_IDLE: begin
          if (pwr_track_warm_start) begin
            state_q <= RX_WARM_CHECK;
          end else begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        RX_WARM_CHECK: begin
          if (warm_accept) begin
            state_q <= RX_VERIFY;
            search_symbols_q <= '0;
          end else if (warm_fail) begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        RX_VERIFY: begin
          if (win_all_boundary) begin
            search_symbols_q <= search_symbols_q + 1'b1;
          end
          if (search_done_q && verify_pass) begin
            state_q <= RX_TRACK;
          end else if (warm_fail) begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        RX_ACQUIRE: begin
          if (acquire_done) begin
            state_q <= RX_SET;
          end else if (acquire_fail) begin
            restart_q <= 1'b1;
          end
        end
        RX_SET: begin
          if (win_all_boundary) begin
            state_q <= RX_SEARCH;
            search_failures_q <= '0;
            search_symbols_q <= '0;
          end else if (set_timeout) begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        RX_SEARCH: begin
          if (win_all_boundary) begin
            search_symbols_q <= search_symbols_q + 1'b1;
          end
          if (search_done_q && search_success) begin
            state_q <= RX_TRACK;
          end else if ((search_done_q && !search_success) || search_stalled) begin
            search_symbols_q <= '0;
            if (search_exhausted) begin
              state_q   <= RX_ACQUIRE;
              restart_q <= 1'b1;
            end else begin
              search_failures_q <= search_failures_q + 1'b1;
            end
          end
        end
        RX_TRACK: begin
          if (lock_lost) begin
            state_q   <= RX_ACQUIRE;
            restart_q <= 1'b1;
          end
        end
        default: begin
          state_q <= RX_IDLE;
        end
      endcase
    end
  end

  // Watchdog of acquisition, warm check and window set, restarted on every state change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_q <= '0;
    end else if (restart_q
        || !(state_q == RX_ACQUIRE || state_q == RX_SET || state_q == RX_WARM_CHECK)
        || ((state_q == RX_ACQUIRE || state_q == RX_WARM_CHECK) && acq_track_done)) begin
      watchdog_q <= '0;
    end else if (!watchdog_expired) begin
      watchdog_q <= watchdog_q + 1'b1;
    end
  end

  // Search, or verification of the retained offset on tracked walks
  assign search_start = run && ((state_q == RX_SET && win_all_boundary) || warm_accept
      || (state_q == RX_SEARCH && ((search_done_q && !search_success) || search_stalled)
      && !search_exhausted));
  assign search_clear = !run || restart_q || search_stalled || warm_fail;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      search_done_q <= 1'b0;
    end else begin
      search_done_q <= search_done && search_state && !search_clear;
    end
  end

  // Events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_reg_events <= '0;
    end else begin
      track_reg_events <= '0;
      track_reg_events.acq_done <= run && acquire_done;
      track_reg_events.acq_fail <= run && (acquire_fail || set_timeout);
      track_reg_events.search_fail <= run && (state_q == RX_SEARCH)
          && ((search_done_q && !search_success) || search_stalled);
      track_reg_events.lock_loss <= run && lock_lost;
      track_reg_events.warm_fail <= warm_fail;
    end
  end

endmodule
