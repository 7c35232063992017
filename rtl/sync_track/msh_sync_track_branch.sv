// Branch control of the two-branch build. At every boundary each branch's state (off, settling,
// capturing, in service) follows the applied enable mask, its settle count, its last noise average
// and the pending-disable rule, and the weights of the symbol that drains next are formed from the
// averages of the qualified branches in service. A cold attempt start, an acquisition result and
// a warm wake set the states and weights as the start decides.

module msh_sync_track_branch
  import msh_pkg::*;
#(
    parameter int NOISE_W = 34
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  msh_branch_mask_t                                         cfg_enable,
    input  logic               [   BRANCH_SETTLE_W-1:0]              cfg_settle,
    input  logic               [BRANCH_NOISE_AVG_W-1:0]              cfg_noise_avg,
    input  logic               [BRANCH_SNR_FLOOR_W-1:0]              cfg_snr_floor,
    // starts
    input  logic                                                     branch_attempt,
    input  logic                                                     branch_acquired,
    input  msh_branch_mask_t                                         branch_participants,
    input  logic                                                     branch_warm_restore,
    // the applied mask after a wake comes from the register file
    /* verilator lint_off UNUSEDSIGNAL */
    input  msh_branch_retain_t                                       branch_retain,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                     branch_warm_accept,
    input  msh_branch_mask_t                                         branch_warm_passed,
    input  logic                                                     branch_warm_fail,
    input  logic                                                     branch_boundary,
    // one measured symbol of a branch
    input  msh_branch_mask_t                                         measure_valid,
    input  logic               [          ANTENNAS-1:0][NOISE_W-1:0] measure_noise,
    input  logic               [          ANTENNAS-1:0][NOISE_W-1:0] measure_pilot,
    // states, weights and drops
    output msh_branch_state_t  [          ANTENNAS-1:0]              branch_state,
    output msh_branch_mask_t                                         branch_capture,
    output msh_branch_mask_t                                         branch_service,
    output msh_weight_t        [          ANTENNAS-1:0]              branch_weight,
    output msh_weight_t        [          ANTENNAS-1:0]              branch_root,
    output msh_branch_mask_t                                         branch_acq,
    output msh_branch_mask_t                                         branch_drop,
    output msh_branch_mask_t                                         branch_averaged,
    output msh_branch_mask_t                                         branch_qualified,
    output logic               [          ANTENNAS-1:0][NOISE_W-1:0] branch_noise,
    output logic               [          ANTENNAS-1:0][NOISE_W-1:0] branch_pilot,
    output msh_branch_retain_t                                       branch_retain_out
);

  localparam int BLOCK_W = 8;
  localparam int QUALIFY_W = NOISE_W + BRANCH_SNR_FLOOR_W;
  localparam int HISTORY_W = 3;

  msh_branch_state_t [ANTENNAS-1:0] state_q;
  logic [ANTENNAS-1:0][BRANCH_SETTLE_W-1:0] settle_q;
  logic [ANTENNAS-1:0][1:0] captured_q;
  logic [ANTENNAS-1:0][HISTORY_W-1:0] term_history_q;
  logic [ANTENNAS-1:0][HISTORY_W-1:0] term_window;
  msh_branch_mask_t two_sided_q;
  logic [BRANCH_NOISE_AVG_W-1:0] noise_avg_q;
  logic block_restart;
  logic [ANTENNAS-1:0][BLOCK_W-1:0] block_count_q;
  logic [ANTENNAS-1:0][NOISE_W-1:0] block_noise_q;
  logic [ANTENNAS-1:0][NOISE_W-1:0] block_pilot_q;
  msh_branch_mask_t block_full;
  msh_branch_mask_t averaged_q;
  msh_branch_mask_t fresh_q;
  msh_branch_mask_t judge_q;
  msh_branch_mask_t qualified_q;
  logic [ANTENNAS-1:0][QUALIFY_W-1:0] pilot_scaled_q;
  logic [ANTENNAS-1:0][QUALIFY_W-1:0] noise_scaled_q;

  msh_branch_state_t [ANTENNAS-1:0] state_next;
  msh_branch_mask_t service_now;
  msh_branch_mask_t service_next;
  msh_branch_mask_t leaves;
  msh_branch_mask_t enters;
  msh_branch_mask_t reference;
  logic [NOISE_W-1:0] noise_min;
  logic weights_start_q;
  logic [NOISE_W-1:0] noise_min_q;
  msh_branch_mask_t reference_q;
  msh_branch_mask_t weight_done;
  msh_weight_t [ANTENNAS-1:0] weight_value;
  msh_weight_t [ANTENNAS-1:0] root_value;
  msh_weight_t [ANTENNAS-1:0] weight_q;
  msh_weight_t [ANTENNAS-1:0] root_q;
  msh_branch_mask_t drop_q;
  msh_branch_mask_t acq_q;

  // Terms of the three symbols in the data delay: the last one's weight is the one held now
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_service
    assign service_now[a] = state_q[a].state == BRANCH_IN_SERVICE;
    assign term_window[a] = {
      term_history_q[a][HISTORY_W-2:0], service_now[a] && two_sided_q[a] && weight_q[a] != '0
    };
  end

  // Boundary decisions: enable and disable, settling, joins and leaves
  always_comb begin
    state_next = state_q;
    leaves = '0;
    enters = '0;
    for (int a = 0; a < ANTENNAS; a++) begin
      case (state_q[a].state)
        BRANCH_OFF: begin
          if (cfg_enable[a]) begin
            state_next[a].state = BRANCH_SETTLING;
            enters[a] = 1'b1;
          end
        end
        BRANCH_SETTLING: begin
          if (!cfg_enable[a]) begin
            leaves[a] = 1'b1;
          end else if (settle_q[a] == '0) begin
            state_next[a].state = BRANCH_CAPTURING;
          end
        end
        BRANCH_CAPTURING: begin
          if (!cfg_enable[a]) begin
            leaves[a] = 1'b1;
          end else if (averaged_q[a] && qualified_q[a]) begin
            state_next[a].state = BRANCH_IN_SERVICE;
          end
        end
        default: begin
          state_next[a].disable_pending = !cfg_enable[a];
          if (fresh_q[a] && !qualified_q[a]) begin
            state_next[a].state = BRANCH_CAPTURING;
          end
        end
      endcase
    end

    // A pending disable leaves once another branch in service has carried a valid term in each
    // of the three symbols held in the data delay
    for (int a = 0; a < ANTENNAS; a++) begin
      if (service_now[a] && !cfg_enable[a]) begin
        for (int b = 0; b < ANTENNAS; b++) begin
          if (b != a && service_now[b] && cfg_enable[b] && term_window[b] == '1) begin
            leaves[a] = 1'b1;
          end
        end
      end
    end

    for (int a = 0; a < ANTENNAS; a++) begin
      if (leaves[a]) begin
        state_next[a] = '{state: BRANCH_OFF, disable_pending: 1'b0};
      end
      service_next[a] = state_next[a].state == BRANCH_IN_SERVICE;
    end

    // Never leave the measurements empty: the set of the previous boundary stays
    if (service_next == '0) begin
      for (int a = 0; a < ANTENNAS; a++) begin
        if (service_now[a]) begin
          state_next[a].state = BRANCH_IN_SERVICE;
          service_next[a] = 1'b1;
        end
      end
    end
  end

  // Reference: qualified branches in service with a full average, and their least noise
  always_comb begin
    reference = service_next & averaged_q & qualified_q;
    noise_min = '1;
    for (int a = 0; a < ANTENNAS; a++) begin
      if (reference[a] && branch_noise[a] < noise_min) begin
        noise_min = branch_noise[a];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '0;
      settle_q <= '0;
      captured_q <= '0;
      term_history_q <= '0;
      two_sided_q <= '0;
      drop_q <= '0;
      acq_q <= '0;
      weights_start_q <= 1'b0;
      noise_min_q <= '0;
      reference_q <= '0;
      weight_q <= '0;
      root_q <= '0;
    end else begin
      drop_q <= '0;
      weights_start_q <= 1'b0;
      if (branch_attempt) begin
        // Every pending disable takes effect, every settle time ends
        acq_q <= cfg_enable;
        for (int a = 0; a < ANTENNAS; a++) begin
          state_q[a] <= '{
              state: cfg_enable[a] ? BRANCH_CAPTURING : BRANCH_OFF,
              disable_pending: 1'b0
          };
          drop_q[a] <= (state_q[a].state != BRANCH_OFF) && !cfg_enable[a];
        end
        captured_q <= '0;
        term_history_q <= '0;
        two_sided_q <= '0;
        weight_q <= '0;
        root_q <= '0;
      end else if (branch_acquired) begin
        for (int a = 0; a < ANTENNAS; a++) begin
          if (branch_participants[a] && state_q[a].state == BRANCH_CAPTURING) begin
            state_q[a].state <= BRANCH_IN_SERVICE;
            weight_q[a] <= BRANCH_WEIGHT_ONE;
            root_q[a] <= BRANCH_WEIGHT_ONE;
          end
        end
      end else if (branch_warm_restore) begin
        state_q <= branch_retain.state;
        weight_q <= branch_retain.weight;
        root_q <= branch_retain.root;
        captured_q <= '1;
        term_history_q <= '0;
        two_sided_q <= '0;
      end else if (branch_warm_accept) begin
        // Branches that passed the warm check keep their retained weights
        for (int a = 0; a < ANTENNAS; a++) begin
          if (state_q[a].state == BRANCH_IN_SERVICE && !branch_warm_passed[a]) begin
            state_q[a].state <= BRANCH_CAPTURING;
            weight_q[a] <= '0;
            root_q[a] <= '0;
          end else if (state_q[a].state == BRANCH_SETTLING) begin
            state_q[a].state <= BRANCH_CAPTURING;
          end
        end
      end else if (branch_warm_fail) begin
        drop_q <= acq_q;
      end else if (branch_boundary) begin
        state_q <= state_next;
        drop_q <= leaves | enters;
        weights_start_q <= reference != '0;
        noise_min_q <= noise_min;
        reference_q <= reference;
        for (int a = 0; a < ANTENNAS; a++) begin
          if (enters[a]) begin
            settle_q[a] <= cfg_settle;
          end else if (settle_q[a] != '0) begin
            settle_q[a] <= settle_q[a] - 1'b1;
          end
          if (state_next[a].state == BRANCH_CAPTURING || state_next[a].state == BRANCH_IN_SERVICE)
          begin
            // the first two-sided estimate is for the third symbol after the first captured one
            two_sided_q[a] <= captured_q[a] == 2'd3;
            if (captured_q[a] != 2'd3) begin
              captured_q[a] <= captured_q[a] + 1'b1;
            end
          end else begin
            two_sided_q[a] <= 1'b0;
            captured_q[a]  <= '0;
          end
          term_history_q[a] <= term_window[a];
          // Held weights apply to the branches still in service only
          if (!service_next[a]) begin
            weight_q[a] <= '0;
            root_q[a]   <= '0;
          end
        end
      end else begin
        for (int a = 0; a < ANTENNAS; a++) begin
          if (weight_done[a]) begin
            weight_q[a] <= reference_q[a] && service_now[a] ? weight_value[a] : '0;
            root_q[a]   <= reference_q[a] && service_now[a] ? root_value[a] : '0;
          end
        end
      end
    end
  end

  // Weights of the reference branches, zero for the others
  for (genvar a = 0; a < ANTENNAS; a++) begin : g_weight
    msh_sync_track_weight #(
        .NOISE_W(NOISE_W)
    ) u_weight (
        .clk             (clk),
        .rst_n           (rst_n),
        .weight_start    (weights_start_q),
        .weight_noise_min(noise_min_q),
        .weight_noise    (reference_q[a] ? branch_noise[a] : noise_min_q),
        .weight_done     (weight_done[a]),
        .weight_value    (weight_value[a]),
        .weight_root     (root_value[a])
    );
  end

  // Block averages of the measured symbols
  assign block_restart = noise_avg_q != cfg_noise_avg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_avg_q <= '0;
    end else begin
      noise_avg_q <= cfg_noise_avg;
    end
  end

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_average
    logic start_empty;

    assign start_empty = branch_attempt || branch_warm_restore || (branch_boundary && enters[a]);
    assign block_full[a] = measure_valid[a]
        && (block_count_q[a] == BLOCK_W'((1 << noise_avg_q) - 1));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        block_count_q[a] <= '0;
        block_noise_q[a] <= '0;
        block_pilot_q[a] <= '0;
        averaged_q[a] <= 1'b0;
        fresh_q[a] <= 1'b0;
        judge_q[a] <= 1'b0;
        qualified_q[a] <= 1'b0;
        branch_noise[a] <= '0;
        branch_pilot[a] <= '0;
      end else begin
        judge_q[a] <= block_full[a] && !start_empty && !block_restart;
        if (start_empty) begin
          averaged_q[a] <= 1'b0;
          qualified_q[a] <= 1'b0;
          fresh_q[a] <= 1'b0;
        end else if (judge_q[a]) begin
          averaged_q[a] <= 1'b1;
          fresh_q[a] <= 1'b1;
          qualified_q[a] <= pilot_scaled_q[a] > noise_scaled_q[a];
        end else if (branch_boundary) begin
          fresh_q[a] <= 1'b0;
        end
        if (branch_boundary && enters[a]) begin
          branch_noise[a] <= '0;
          branch_pilot[a] <= '0;
        end else if (block_full[a] && !start_empty && !block_restart) begin
          branch_noise[a] <= block_noise_q[a] + measure_noise[a];
          branch_pilot[a] <= block_pilot_q[a] + measure_pilot[a];
        end
        if (start_empty || block_restart || block_full[a]) begin
          block_count_q[a] <= '0;
          block_noise_q[a] <= '0;
          block_pilot_q[a] <= '0;
        end else if (measure_valid[a]) begin
          block_count_q[a] <= block_count_q[a] + 1'b1;
          block_noise_q[a] <= block_noise_q[a] + measure_noise[a];
          block_pilot_q[a] <= block_pilot_q[a] + measure_pilot[a];
        end
      end
    end

    // Qualification 512 P > SNR_FLOOR N, products registered
    always_ff @(posedge clk) begin
      if (block_full[a]) begin
        pilot_scaled_q[a] <= QUALIFY_W'(block_pilot_q[a] + measure_pilot[a]) << 9;
        noise_scaled_q[a] <= QUALIFY_W'(block_noise_q[a] + measure_noise[a])
            * QUALIFY_W'(cfg_snr_floor);
      end
    end
  end

  // Outputs
  assign branch_state = state_q;
  assign branch_service = service_now;
  assign branch_weight = weight_q;
  assign branch_root = root_q;
  // Acquisition takes the branches with the start pulse
  assign branch_acq = branch_attempt ? cfg_enable : acq_q;
  assign branch_drop = drop_q;
  assign branch_averaged = averaged_q;
  assign branch_qualified = qualified_q;

  for (genvar a = 0; a < ANTENNAS; a++) begin : g_capture
    assign branch_capture[a] = state_q[a].state == BRANCH_CAPTURING
        || state_q[a].state == BRANCH_IN_SERVICE;
  end

  assign branch_retain_out = '{
          enable: cfg_enable,
          state: state_q,
          weight: weight_q,
          root: root_q
      };

endmodule
