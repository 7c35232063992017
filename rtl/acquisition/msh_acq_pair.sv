// Crossing pairs of one prefix correlator (lag N, N/32 products).
// Every upward threshold crossing opens an excursion, evaluated once as strong or weak, and an
// excursion close behind the last one joins its edge. A joining excursion that turns strong takes
// a weak edge over at its own crossing. Two edges are kept, each with the guards at whose spacing
// it followed an earlier edge. A crossing pairs with a kept edge one symbol of some guard away
// when both are strong, or when that edge holds the same guard.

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
  localparam int GUARDS = 4;
  localparam int STEP_W = 3;
  localparam int LOG2_W = 4;

  typedef struct packed {
    logic                    valid;
    logic [SAMPLE_CNT_W-1:0] pos;
    logic                    is_strong;
    logic                    aged;
    logic [GUARDS-1:0]       chain_guards;
  } edge_t;

  typedef struct packed {
    logic       valid;
    msh_guard_e guard;
  } spacing_t;

  // Spacing N + Ng within N/64 for the guard Ng, from the N/32 step above N + N/64
  function automatic spacing_t spacing_guard(input logic [SAMPLE_CNT_W-1:0] spacing,
                                             input logic [SAMPLE_CNT_W-1:0] size,
                                             input logic [LOG2_W-1:0] size_log2);
    logic     [SAMPLE_CNT_W-1:0] offset;
    logic     [      STEP_W-1:0] step;
    spacing_t                    result;
    offset = spacing - size - (size >> 6);
    step   = STEP_W'(offset >> (size_log2 - LOG2_W'(5)));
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
  logic                        join_open_q;
  edge_t    [       EDGES-1:0] edge_q;

  logic     [      LOG2_W-1:0] size_log2;
  logic     [SAMPLE_CNT_W-1:0] size;
  logic     [SAMPLE_CNT_W-1:0] join_span;
  logic     [SAMPLE_CNT_W-1:0] reach;
  logic                        entry_taken;
  logic                        pending;
  logic                        aging;
  logic                        rising;
  logic                        falling;
  logic                        evaluate_strong;
  logic                        evaluate_weak;
  logic                        evaluate;
  logic     [SAMPLE_CNT_W-1:0] crossing_pos;
  logic                        fall_near;
  logic                        rising_joins;
  logic                        joins;
  logic                        takes_over;
  logic                        joined_test;
  logic     [SAMPLE_CNT_W-1:0] test_pos;
  logic     [SAMPLE_CNT_W-1:0] distance          [EDGES];
  logic     [       EDGES-1:0] beyond;
  logic     [       EDGES-1:0] stale;
  logic                        keep_newest;
  spacing_t [       EDGES-1:0] spacing;
  logic     [       EDGES-1:0] fits;
  logic     [       EDGES-1:0] pairs;
  edge_t                       crossing_edge;
  edge_t                       kept_edge;

  // Geometry of the mode
  assign size_log2 = LOG2_W'(fft_log2(ctrl_mode));
  assign size = SAMPLE_CNT_W'(1) << size_log2;
  assign join_span = size >> 5;
  assign reach = size + (size >> 2) + (size >> 6);

  // Excursion. A flush or a seed takes the place of the entry of its clock, which so can neither
  // open an excursion nor complete a pair.
  assign entry_taken = entry_here && !ctrl_flush && !ctrl_seed;
  assign pending = in_excursion_q && !excursion_done_q;
  assign rising = entry_taken && entry_above && !in_excursion_q;
  assign falling = entry_taken && !entry_above && in_excursion_q;
  assign evaluate_strong = entry_taken && entry_above && entry_strong && (rising || pending);
  assign evaluate_weak = falling && pending;
  assign evaluate = evaluate_strong || evaluate_weak;

  // Join to the newest edge
  assign crossing_pos = pending ? excursion_pos_q : entry_pos;
  assign fall_near = join_open_q && ((entry_pos - fall_pos_q) < join_span);
  assign rising_joins = edge_q[NEWEST].valid && fall_near;
  assign joins = rising ? rising_joins : (pending && excursion_joins_q);

  // A weak stray excursion just ahead of a prefix would otherwise hold its edge early, so a strong
  // joining excursion moves a weak edge to its own crossing and is tested from there, as a new edge
  assign takes_over = joins && evaluate_strong && !edge_q[NEWEST].is_strong;
  assign joined_test = joins && !takes_over;
  assign test_pos = joined_test ? edge_q[NEWEST].pos : crossing_pos;

  // Edges at the reach or beyond are too old to pair. Without an excursion to evaluate or a join,
  // every later test lies at the entry or after it, so such an edge is marked aged for good, which
  // keeps a distance that wraps the sample count from reading as young again.
  assign aging = entry_taken && !pending && !joins;

  always_comb begin
    for (int index = 0; index < EDGES; index++) begin
      distance[index] = test_pos - edge_q[index].pos;
      beyond[index] = distance[index] >= reach;
      stale[index] = !edge_q[index].valid || edge_q[index].aged || beyond[index];
      spacing[index] = spacing_guard(distance[index], size, size_log2);
      fits[index] = edge_q[index].valid && spacing[index].valid
          && !(joins && (index == NEWEST)) && (joined_test || !edge_q[index].aged);
      pairs[index] = fits[index] && ((evaluate_strong && edge_q[index].is_strong)
          || edge_q[index].chain_guards[spacing[index].guard]);
    end
  end

  assign pair_hit = evaluate && (pairs != '0);
  assign pair_guard = pairs[NEWEST] ? spacing[NEWEST].guard : spacing[0].guard;
  assign pair_pos = test_pos;
  assign pair_strong = evaluate_strong;

  // Displacement: a stale edge first, then a weak one, then the older one
  assign keep_newest = stale[0] || (!stale[NEWEST]
      && (edge_q[NEWEST].is_strong || !edge_q[0].is_strong));

  always_comb begin
    crossing_edge = '{
        valid: 1'b1,
        pos: crossing_pos,
        is_strong: evaluate_strong,
        aged: 1'b0,
        chain_guards: '0
    };
    for (int index = 0; index < EDGES; index++) begin
      if (fits[index]) crossing_edge.chain_guards[spacing[index].guard] = 1'b1;
    end
    kept_edge = keep_newest ? edge_q[NEWEST] : edge_q[0];
    kept_edge.valid = keep_newest ? !stale[NEWEST] : !stale[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_excursion_q    <= 1'b1;
      excursion_done_q  <= 1'b1;
      excursion_pos_q   <= '0;
      excursion_joins_q <= 1'b0;
      fall_pos_q        <= '0;
      join_open_q       <= 1'b0;
      edge_q            <= '0;
    end else if (ctrl_flush) begin
      // An excursion in progress at the start has no crossing of its own
      in_excursion_q   <= 1'b1;
      excursion_done_q <= 1'b1;
      join_open_q      <= 1'b0;
      edge_q           <= '0;
    end else if (ctrl_seed) begin
      in_excursion_q <= 1'b1;
      excursion_done_q <= 1'b1;
      fall_pos_q <= seed_pos;
      join_open_q <= 1'b1;
      edge_q[0] <= '0;
      edge_q[NEWEST] <= '{
          valid: 1'b1,
          pos: seed_pos,
          is_strong: seed_strong,
          aged: 1'b0,
          chain_guards: GUARDS'(1) << seed_guard
      };
    end else if (entry_taken) begin
      in_excursion_q   <= entry_above;
      excursion_done_q <= rising ? evaluate_strong : (excursion_done_q || evaluate);
      if (rising) begin
        excursion_pos_q   <= entry_pos;
        excursion_joins_q <= rising_joins;
      end
      if (falling) begin
        fall_pos_q  <= entry_pos;
        join_open_q <= 1'b1;
      end else if (!in_excursion_q && !fall_near) begin
        join_open_q <= 1'b0;
      end
      if (evaluate && !joins) begin
        edge_q <= {crossing_edge, kept_edge};
      end else if (takes_over) begin
        edge_q[NEWEST] <= crossing_edge;
      end else begin
        if (evaluate_strong) edge_q[NEWEST].is_strong <= 1'b1;
        if (aging) begin
          for (int index = 0; index < EDGES; index++) begin
            if (beyond[index]) edge_q[index].aged <= 1'b1;
          end
        end
      end
    end
  end

endmodule
