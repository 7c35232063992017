// Crossing pairs of one prefix correlator (lag N, N/32 products).
// Every upward threshold crossing opens an excursion, which counts as strong once it reaches the
// strong level and as weak when it ends below it. An excursion that rises within N/32 of the end
// of the last one belongs to the same prefix and joins its edge, which keeps its first position.
// Two edges are kept, and a crossing pairs with an older edge whose spacing is one symbol of N
// with one of the four guards, within N/64. Two strong crossings pair at once. A weak crossing
// pairs only with an edge that was itself one such spacing after an earlier edge, so three
// crossings at one spacing stand in for the strength that two strong ones give. A new edge
// displaces an edge too old to pair first, then a weak one, then the older one.

module msh_acq_pair
  import msh_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          ctrl_flush,
    input  logic                          ctrl_seed,
    input  msh_mode_e                     ctrl_mode,
    input  logic       [SAMPLE_CNT_W-1:0] seed_pos,
    input  logic                          seed_strong,
    input  msh_guard_e                    seed_guard,
    input  logic                          entry_here,
    input  logic                          entry_above,
    input  logic                          entry_strong,
    input  logic       [SAMPLE_CNT_W-1:0] entry_pos,
    output logic                          pair_hit,
    output msh_guard_e                    pair_guard,
    output logic       [SAMPLE_CNT_W-1:0] pair_pos,
    output logic                          pair_strong
);

  localparam int EDGES = 2;
  localparam int NEWEST = EDGES - 1;
  localparam int STEP_W = 3;

  typedef struct packed {
    logic                    valid;
    logic [SAMPLE_CNT_W-1:0] pos;
    logic                    is_strong;
    logic                    chained;
    msh_guard_e              chain_guard;
  } edge_t;

  typedef struct packed {
    logic       valid;
    msh_guard_e guard;
  } spacing_t;

  // Spacing N + Ng within N/64 for the guard Ng, from the N/32 step above N + N/64
  function automatic spacing_t spacing_guard(input logic [SAMPLE_CNT_W-1:0] spacing,
                                             input msh_mode_e mode);
    logic     [SAMPLE_CNT_W-1:0] size;
    logic     [SAMPLE_CNT_W-1:0] offset;
    logic     [      STEP_W-1:0] step;
    spacing_t                    result;
    size   = SAMPLE_CNT_W'(1) << fft_log2(mode);
    offset = spacing - size - (size >> 6);
    step   = STEP_W'(offset >> (fft_log2(mode) - 5));
    result = '{valid: 1'b0, guard: GUARD_1_32};
    if (offset < (size >> 2)) begin
      unique case (step)
        3'd0: result = '{valid: 1'b1, guard: GUARD_1_32};
        3'd1: result = '{valid: 1'b1, guard: GUARD_1_16};
        3'd3: result = '{valid: 1'b1, guard: GUARD_1_8};
        3'd7: result = '{valid: 1'b1, guard: GUARD_1_4};
        default: ;
      endcase
    end
    return result;
  endfunction

  logic                        in_excursion_q;
  logic                        excursion_done_q;
  logic     [SAMPLE_CNT_W-1:0] excursion_pos_q;
  logic                        excursion_joins_q;
  logic     [SAMPLE_CNT_W-1:0] fall_pos_q;
  edge_t    [       EDGES-1:0] edge_q;

  logic                        entry_taken;
  logic                        rising;
  logic                        falling;
  logic                        evaluate_strong;
  logic                        evaluate_weak;
  logic                        evaluate;
  logic     [SAMPLE_CNT_W-1:0] crossing_pos;
  logic     [SAMPLE_CNT_W-1:0] join_span;
  logic                        rising_joins;
  logic                        joins;
  logic     [SAMPLE_CNT_W-1:0] test_pos;
  logic     [SAMPLE_CNT_W-1:0] reach;
  logic     [SAMPLE_CNT_W-1:0] distance          [EDGES];
  logic     [       EDGES-1:0] stale;
  logic                        keep_newest;
  spacing_t [       EDGES-1:0] spacing;
  logic     [       EDGES-1:0] fits;
  logic     [       EDGES-1:0] pairs;
  edge_t                       crossing_edge;

  // Excursion. A flush or a seed takes the place of the entry of its clock, which so can neither
  // open an excursion nor complete a pair.
  assign entry_taken = entry_here && !ctrl_flush && !ctrl_seed;
  assign rising = entry_taken && entry_above && !in_excursion_q;
  assign falling = entry_taken && !entry_above && in_excursion_q;
  assign crossing_pos = rising ? entry_pos : excursion_pos_q;
  assign evaluate_strong = entry_taken && entry_above && entry_strong
      && (rising || !excursion_done_q);
  assign evaluate_weak = falling && !excursion_done_q;
  assign evaluate = evaluate_strong || evaluate_weak;

  // An excursion close behind the last one joins the newest edge and tests from its position
  assign join_span = (SAMPLE_CNT_W'(1) << fft_log2(ctrl_mode)) >> 5;
  assign rising_joins = edge_q[NEWEST].valid && ((entry_pos - fall_pos_q) < join_span);
  assign joins = rising ? rising_joins : excursion_joins_q;
  assign test_pos = joins ? edge_q[NEWEST].pos : crossing_pos;

  // Pair test against the kept edges. An edge at the reach, the first spacing past the GI 1/4
  // window, or further is too old to pair.
  assign reach = (SAMPLE_CNT_W'(1) << fft_log2(
      ctrl_mode
  )) + ((SAMPLE_CNT_W'(17) << fft_log2(
      ctrl_mode
  )) >> 6);

  always_comb begin
    for (int index = 0; index < EDGES; index++) begin
      distance[index] = test_pos - edge_q[index].pos;
      stale[index] = !edge_q[index].valid || (distance[index] >= reach);
      spacing[index] = spacing_guard(distance[index], ctrl_mode);
      fits[index] = edge_q[index].valid && spacing[index].valid && !(joins && (index == NEWEST));
      pairs[index] = fits[index] && ((evaluate_strong && edge_q[index].is_strong)
          || (edge_q[index].chained && (edge_q[index].chain_guard == spacing[index].guard)));
    end
  end

  assign pair_hit = evaluate && (pairs != '0);
  assign pair_guard = pairs[NEWEST] ? spacing[NEWEST].guard : spacing[0].guard;
  assign pair_pos = test_pos;
  assign pair_strong = evaluate_strong;

  assign keep_newest = stale[0] || (!stale[NEWEST]
      && (edge_q[NEWEST].is_strong || !edge_q[0].is_strong));

  assign crossing_edge = '{
          valid: 1'b1,
          pos: crossing_pos,
          is_strong: evaluate_strong,
          chained: fits != '0,
          chain_guard: fits[NEWEST] ? spacing[NEWEST].guard : spacing[0].guard
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_excursion_q    <= 1'b1;
      excursion_done_q  <= 1'b1;
      excursion_pos_q   <= '0;
      excursion_joins_q <= 1'b0;
      fall_pos_q        <= '0;
      edge_q            <= '0;
    end else if (ctrl_flush) begin
      // An excursion in progress at the start has no crossing of its own
      in_excursion_q   <= 1'b1;
      excursion_done_q <= 1'b1;
      edge_q           <= '0;
    end else if (ctrl_seed) begin
      in_excursion_q <= 1'b1;
      excursion_done_q <= 1'b1;
      fall_pos_q <= seed_pos;
      edge_q[0] <= '0;
      edge_q[NEWEST] <= '{
          valid: 1'b1,
          pos: seed_pos,
          is_strong: seed_strong,
          chained: 1'b1,
          chain_guard: seed_guard
      };
    end else if (entry_taken) begin
      in_excursion_q   <= entry_above;
      excursion_done_q <= rising ? evaluate_strong : (excursion_done_q || evaluate);
      if (rising) begin
        excursion_pos_q   <= entry_pos;
        excursion_joins_q <= rising_joins;
      end
      if (falling) fall_pos_q <= entry_pos;
      if (evaluate && !joins) begin
        edge_q <= {crossing_edge, keep_newest ? edge_q[NEWEST] : edge_q[0]};
      end else if (evaluate) begin
        if (evaluate_strong) edge_q[NEWEST].is_strong <= 1'b1;
        if (!edge_q[NEWEST].chained && crossing_edge.chained) begin
          edge_q[NEWEST].chained     <= 1'b1;
          edge_q[NEWEST].chain_guard <= crossing_edge.chain_guard;
        end
      end
    end
  end

endmodule
