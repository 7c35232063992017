// Assertions of the carrier sequencer

module msh_carrier_seq_chk
  import msh_pkg::*;
#(
    parameter int SHIFT_W = 6
) (
    input logic                                             clk,
    input logic                                             rst_n,
    input logic                                             fft_seq_ready,
    input logic                                             fft_seq_valid,
    input logic                                             seq_fft_rd,
    input logic                                             seq_fft_done,
    input logic                                             seq_all_valid,
    input logic                                             seq_all_sym_start,
    input logic                                             seq_all_sym_end,
    input logic                                             ready_pending_q,
    input logic                                             return_valid,
    input logic                                             return_slot,
    input logic             [             1:0]              slot_full_q,
    input logic             [             1:0]              read_credit_q,
    input logic                                             emit,
    input logic                                             emit_last,
    input logic                                             search_q,
    input logic                                             cp_head_valid,
    input logic                                             tps_head_valid,
    input logic             [ CP_MAP_ADDR_W:0]              cp_fetch_left,
    input logic             [TPS_MAP_ADDR_W:0]              tps_fetch_left,
    input logic                                             cp_fetch_pending,
    input logic                                             tps_fetch_pending,
    input logic             [    ANTENNAS-1:0][SHIFT_W-1:0] exponent_shifts,
    input logic                                             drain_take,
    input logic             [    ANTENNAS-1:0]              rotated_valid,
    input msh_branch_mask_t                                 seq_all_branch_valid,
    input logic             [             1:0]              state_q
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_SETUP = 2'd1;
  // Past this right shift every value rounds to zero, and the sequencer has no clamp for it
  localparam logic signed [SHIFT_W-1:0] RIGHT_SHIFT_FLOOR = -SHIFT_W'(FFT_W + 1);

  // Fixed result latency
  assert property (@(posedge clk) disable iff (!rst_n) fft_seq_valid == return_valid)
  else $error("FFT result out of its fixed latency");

  // Flop slots
  assert property (@(posedge clk) disable iff (!rst_n) return_valid |-> !slot_full_q[return_slot])
  else $error("group returned into a full slot");

  assert property (@(posedge clk) disable iff (!rst_n) read_credit_q <= 2'd2)
  else $error("read credit overflow");

  // Carrier rate: once started, exactly one carrier per two clocks
  assert property (@(posedge clk) disable iff (!rst_n) emit && !emit_last |-> ##2 emit)
  else $error("carrier stream stalled");

  assert property (@(posedge clk) disable iff (!rst_n) seq_all_valid |=> !seq_all_valid)
  else $error("two carriers in consecutive clocks");

  // List heads present when needed
  assert property (@(posedge clk) disable iff (!rst_n)
      emit && !search_q && (cp_fetch_left != '0 || cp_fetch_pending) |-> cp_head_valid)
  else $error("continual-pilot list not ready");

  assert property (@(posedge clk) disable iff (!rst_n)
      emit && !search_q && (tps_fetch_left != '0 || tps_fetch_pending) |-> tps_head_valid)
  else $error("TPS list not ready");

  // Exponent shift of every lane within the unclamped right-shift range
  for (genvar branch = 0; branch < ANTENNAS; branch++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) state_q == STATE_SETUP |-> $signed(
        exponent_shifts[branch]
    ) >= RIGHT_SHIFT_FLOOR)
    else $error("right shift past the range without a clamp");
  end

  // Lanes in lockstep, valid bits held through the drain
  assert property (@(posedge clk) disable iff (!rst_n) rotated_valid == '0 || rotated_valid == '1)
  else $error("branch lanes out of step");

  assert property (@(posedge clk) disable iff (!rst_n) !drain_take |=> $stable(
      seq_all_branch_valid
  ))
  else $error("branch valid bits changed inside a drain");

  // Drain handshake
  assert property (@(posedge clk) disable iff (!rst_n) state_q == STATE_IDLE |-> !seq_fft_rd)
  else $error("group read outside a drain");

  assert property (@(posedge clk) disable iff (!rst_n) fft_seq_ready |-> !ready_pending_q)
  else $error("result ready lost, two pending");

  assert property (@(posedge clk) disable iff (!rst_n) seq_fft_done |-> state_q != STATE_IDLE)
  else $error("drain done outside a drain");

  assert property (@(posedge clk) disable iff (!rst_n)
      seq_all_sym_start |-> !seq_all_valid && !seq_all_sym_end)
  else $error("symbol start overlaps carriers");

endmodule

bind msh_carrier_seq msh_carrier_seq_chk #(
    .SHIFT_W(SHIFT_W)
) u_msh_carrier_seq_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .fft_seq_ready       (fft_seq_ready),
    .fft_seq_valid       (fft_seq_valid),
    .seq_fft_rd          (seq_fft_rd),
    .seq_fft_done        (seq_fft_done),
    .seq_all_valid       (seq_all_valid),
    .seq_all_sym_start   (seq_all_sym_start),
    .seq_all_sym_end     (seq_all_sym_end),
    .ready_pending_q     (ready_pending_q),
    .return_valid        (return_valid),
    .return_slot         (return_slot),
    .slot_full_q         (slot_full_q),
    .read_credit_q       (read_credit_q),
    .emit                (emit),
    .emit_last           (emit_last),
    .search_q            (search_q),
    .cp_head_valid       (cp_head_valid),
    .tps_head_valid      (tps_head_valid),
    .cp_fetch_left       (u_cp_list.fetch_left_q),
    .tps_fetch_left      (u_tps_list.fetch_left_q),
    .cp_fetch_pending    (|u_cp_list.fetch_pending_q),
    .tps_fetch_pending   (|u_tps_list.fetch_pending_q),
    .exponent_shifts     (exponent_shifts),
    .drain_take          (drain_take),
    .rotated_valid       (rotated_valid),
    .seq_all_branch_valid(seq_all_branch_valid),
    .state_q             (state_q)
);
