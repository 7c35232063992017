// Assertions of one crossing-pair tracker, bound into msh_acq_pair

module msh_acq_pair_chk
  import msh_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          ctrl_flush,
    input logic                          ctrl_seed,
    input logic       [SAMPLE_CNT_W-1:0] size,
    input logic       [SAMPLE_CNT_W-1:0] seed_pos,
    input msh_guard_e                    seed_guard,
    input logic                          entry_here,
    input logic                          entry_above,
    input logic                          entry_strong,
    input logic       [SAMPLE_CNT_W-1:0] entry_pos,
    input logic                          pair_hit,
    input msh_guard_e                    pair_guard,
    input logic       [SAMPLE_CNT_W-1:0] pair_pos,
    input logic                          pair_strong,
    input logic                          evaluate,
    input logic                          joins,
    input logic       [             1:0] edge_valid,
    input logic       [             1:0] edge_strong,
    input logic       [SAMPLE_CNT_W-1:0] edge_pos         [2],
    input logic       [             1:0] edge_aged,
    input logic       [             3:0] edge_chain_guards[2]
);

  localparam int OLDER = 0;
  localparam int NEWER = 1;
  localparam logic [SAMPLE_CNT_W-1:0] HALF_RANGE = SAMPLE_CNT_W'(1) << (SAMPLE_CNT_W - 1);

  // Window half-width N/64 and the first spacing past the GI 1/4 window
  logic [SAMPLE_CNT_W-1:0] window_half;
  logic [SAMPLE_CNT_W-1:0] reach;
  logic [SAMPLE_CNT_W-1:0] centre;
  logic [SAMPLE_CNT_W-1:0] spacing     [2];
  logic [             1:0] in_window;
  logic [             1:0] too_old;
  logic [             1:0] qualifies;
  logic                    takes_over;
  logic                    joined_test;

  // A joining excursion that turns strong while the newer edge is weak takes that edge over and
  // is tested from its own crossing, as a new edge
  assign takes_over  = evaluate && joins && pair_strong && !edge_strong[NEWER];
  assign joined_test = joins && !takes_over;

  always_comb begin
    window_half = size >> 6;
    reach = size + (size >> 2) + window_half;
    centre = size + (size >> (5 - int'(pair_guard)));
    for (int index = 0; index < 2; index++) begin
      spacing[index] = pair_pos - edge_pos[index];
      in_window[index] = edge_valid[index] && (spacing[index] >= centre - window_half)
          && (spacing[index] < centre + window_half);
      too_old[index] = (spacing[index] >= reach);
      qualifies[index] = in_window[index] && (joined_test || !edge_aged[index])
          && ((pair_strong && edge_strong[index]) || edge_chain_guards[index][pair_guard]);
    end
  end

  // The excursion rule, kept here from the entries alone: an entry above the threshold outside an
  // excursion opens one, which is evaluated once, at its first strong entry or else at its end. A
  // flush or a seed marks an excursion as running and evaluated, and takes the clock's entry.
  logic                    taken;
  logic                    in_excursion_q;
  logic                    evaluated_q;
  logic                    expect_evaluation;
  logic [SAMPLE_CNT_W-1:0] rise_pos_q;
  logic [SAMPLE_CNT_W-1:0] crossing_pos;

  assign taken = entry_here && !ctrl_flush && !ctrl_seed;
  assign expect_evaluation = taken
      && ((entry_above && entry_strong && (!in_excursion_q || !evaluated_q))
      || (!entry_above && in_excursion_q && !evaluated_q));
  assign crossing_pos = (entry_above && !in_excursion_q) ? entry_pos : rise_pos_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_excursion_q <= 1'b1;
      evaluated_q    <= 1'b1;
      rise_pos_q     <= '0;
    end else if (ctrl_flush || ctrl_seed) begin
      in_excursion_q <= 1'b1;
      evaluated_q    <= 1'b1;
    end else if (taken) begin
      if (entry_above && !in_excursion_q) begin
        in_excursion_q <= 1'b1;
        evaluated_q    <= entry_strong;
        rise_pos_q     <= entry_pos;
      end else if (entry_above) begin
        evaluated_q <= evaluated_q || entry_strong;
      end else begin
        in_excursion_q <= 1'b0;
        evaluated_q    <= 1'b1;
      end
    end
  end

  // One evaluation per excursion, at its first strong entry or at its end
  property p_one_evaluation;
    @(posedge clk) disable iff (!rst_n) evaluate == expect_evaluation;
  endproperty
  a_one_evaluation :
  assert property (p_one_evaluation)
  else $error("pair tracker evaluation outside the excursion rule");

  property p_hit_on_evaluation;
    @(posedge clk) disable iff (!rst_n) pair_hit |-> expect_evaluation;
  endproperty
  a_hit_on_evaluation :
  assert property (p_hit_on_evaluation)
  else $error("pair reported without an evaluation");

  property p_hit_strength;
    @(posedge clk) disable iff (!rst_n) pair_hit |-> (pair_strong == (entry_above && entry_strong));
  endproperty
  a_hit_strength :
  assert property (p_hit_strength)
  else $error("pair strength is not that of its entry");

  // The guard a pair names has a kept edge in its window, other than the newer one when the
  // excursion joins it, and that edge is strong as the crossing is, or chained at that guard.
  // An aged edge pairs only with a join tested from the newer edge.
  property p_hit_spacing;
    @(posedge clk) disable iff (!rst_n)
      pair_hit |-> qualifies[OLDER] || (qualifies[NEWER] && !joins);
  endproperty
  a_hit_spacing :
  assert property (p_hit_spacing)
  else $error("pair without a strong or chained edge in its guard's window");

  property p_joined_pos;
    @(posedge clk) disable iff (!rst_n) pair_hit && joined_test |-> pair_pos == edge_pos[NEWER];
  endproperty
  a_joined_pos :
  assert property (p_joined_pos)
  else $error("joined excursion tested from another position than its edge");

  property p_takeover_pos;
    @(posedge clk) disable iff (!rst_n) pair_hit && !joined_test |-> pair_pos == crossing_pos;
  endproperty
  a_takeover_pos :
  assert property (p_takeover_pos)
  else $error("excursion tested from another position than its own crossing");

  // A takeover leaves the older edge as it was and the newer one strong at the crossing, with the
  // guards at whose spacing the crossing follows the older edge. The expected edges are held in
  // flops of the reset domain for the check in the next clock.
  logic                    takeover_q;
  logic [SAMPLE_CNT_W-1:0] takeover_pos_q;
  logic [             3:0] takeover_guards_q;
  logic                    older_valid_q;
  logic                    older_strong_q;
  logic [SAMPLE_CNT_W-1:0] older_pos_q;
  logic [             3:0] older_guards_q;
  logic [SAMPLE_CNT_W-1:0] takeover_spacing;
  logic [             3:0] takeover_guards;

  always_comb begin
    takeover_spacing = crossing_pos - edge_pos[OLDER];
    takeover_guards  = '0;
    for (int guard = 0; guard < 4; guard++) begin
      if (edge_valid[OLDER] && !edge_aged[OLDER]
          && (takeover_spacing >= size + (size >> (5 - guard)) - window_half)
          && (takeover_spacing < size + (size >> (5 - guard)) + window_half)) begin
        takeover_guards[guard] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      takeover_q        <= 1'b0;
      takeover_pos_q    <= '0;
      takeover_guards_q <= '0;
      older_valid_q     <= 1'b0;
      older_strong_q    <= 1'b0;
      older_pos_q       <= '0;
      older_guards_q    <= '0;
    end else begin
      takeover_q <= takes_over;
      if (takes_over) begin
        takeover_pos_q    <= crossing_pos;
        takeover_guards_q <= takeover_guards;
        older_valid_q     <= edge_valid[OLDER];
        older_strong_q    <= edge_strong[OLDER];
        older_pos_q       <= edge_pos[OLDER];
        older_guards_q    <= edge_chain_guards[OLDER];
      end
    end
  end

  property p_takeover_edges;
    @(posedge clk) disable iff (!rst_n)
      takeover_q |-> edge_valid[NEWER] && edge_strong[NEWER] && !edge_aged[NEWER]
      && (edge_pos[NEWER] == takeover_pos_q) && (edge_chain_guards[NEWER] == takeover_guards_q)
      && (edge_valid[OLDER] == older_valid_q) && (edge_strong[OLDER] == older_strong_q)
      && (edge_pos[OLDER] == older_pos_q) && (edge_chain_guards[OLDER] == older_guards_q);
  endproperty
  a_takeover_edges :
  assert property (p_takeover_edges)
  else $error("takeover did not move the newer edge to its crossing alone");

  // Edges are kept in order of position, modulo the position range
  property p_edge_order;
    @(posedge clk) disable iff (!rst_n)
      edge_valid[OLDER] |-> edge_valid[NEWER]
      && ((edge_pos[NEWER] - edge_pos[OLDER]) != '0)
      && ((edge_pos[NEWER] - edge_pos[OLDER]) < HALF_RANGE);
  endproperty
  a_edge_order :
  assert property (p_edge_order)
  else $error("kept newer edge is not after the older one");

  property p_flush_empty;
    @(posedge clk) disable iff (!rst_n) ctrl_flush |=> edge_valid == '0;
  endproperty
  a_flush_empty :
  assert property (p_flush_empty)
  else $error("edge left after a flush");

  // The seed is held in flops of the reset domain, because the start values that the first clock
  // samples are not yet reset
  logic                          seeded_q;
  logic       [SAMPLE_CNT_W-1:0] seeded_pos_q;
  msh_guard_e                    seeded_guard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeded_q       <= 1'b0;
      seeded_pos_q   <= '0;
      seeded_guard_q <= GUARD_1_32;
    end else begin
      seeded_q <= ctrl_seed && !ctrl_flush;
      if (ctrl_seed) begin
        seeded_pos_q   <= seed_pos;
        seeded_guard_q <= seed_guard;
      end
    end
  end

  property p_seed_one_edge;
    @(posedge clk) disable iff (!rst_n)
      seeded_q |-> !edge_valid[OLDER] && edge_valid[NEWER]
      && (edge_chain_guards[NEWER] == (4'(1) << seeded_guard_q))
      && (edge_pos[NEWER] == seeded_pos_q);
  endproperty
  a_seed_one_edge :
  assert property (p_seed_one_edge)
  else $error("seed did not load exactly its one edge");

  // Age bound. Outside an excursion still to be evaluated or a join, every later test lies at the
  // entry or after it, so an edge not marked aged was less than the reach behind the last such
  // entry. This keeps a distance that wraps the sample count from pairing.
  logic                    aging;
  logic                    aging_seen_q;
  logic [SAMPLE_CNT_W-1:0] aging_pos_q;
  logic [             1:0] within_reach;

  assign aging = taken && !(in_excursion_q && !evaluated_q) && !joins;

  always_comb begin
    for (int index = 0; index < 2; index++) begin
      within_reach[index] = $signed(aging_pos_q - edge_pos[index]) < $signed(reach);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aging_seen_q <= 1'b0;
      aging_pos_q  <= '0;
    end else if (ctrl_flush || ctrl_seed) begin
      aging_seen_q <= 1'b0;
    end else if (aging) begin
      aging_seen_q <= 1'b1;
      aging_pos_q  <= entry_pos;
    end
  end

  for (genvar index = 0; index < 2; index++) begin : g_age
    property p_age_bound;
      @(posedge clk) disable iff (!rst_n)
        aging_seen_q && edge_valid[index] && !edge_aged[index] |-> within_reach[index];
    endproperty
    a_age_bound :
    assert property (p_age_bound)
    else $error("kept edge older than the reach not marked aged");
  end

  // Cover points
  c_strong_pair :
  cover property (@(posedge clk) disable iff (!rst_n) pair_hit && pair_strong);
  c_third_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) pair_hit && !pair_strong);
  c_joined :
  cover property (@(posedge clk) disable iff (!rst_n) evaluate && joined_test);
  c_takeover :
  cover property (@(posedge clk) disable iff (!rst_n) takes_over);
  c_takeover_pair :
  cover property (@(posedge clk) disable iff (!rst_n) takes_over && pair_hit);
  c_weak_displaced :
  cover property (@(posedge clk) disable iff (!rst_n)
    evaluate && !joins && (edge_valid == 2'b11) && !too_old[OLDER]
    && edge_strong[OLDER] && !edge_strong[NEWER]);
  c_two_chain_guards :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(edge_chain_guards[NEWER]) > 1);
  c_aged_edge :
  cover property (@(posedge clk) disable iff (!rst_n) edge_valid[OLDER] && edge_aged[OLDER]);
  c_stale_displaced :
  cover property (@(posedge clk) disable iff (!rst_n)
    evaluate && !joins && edge_valid[OLDER] && too_old[OLDER]);

endmodule

bind msh_acq_pair msh_acq_pair_chk u_msh_acq_pair_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_flush       (ctrl_flush),
    .ctrl_seed        (ctrl_seed),
    .size             (size),
    .seed_pos         (seed_pos),
    .seed_guard       (seed_guard),
    .entry_here       (entry_here),
    .entry_above      (entry_above),
    .entry_strong     (entry_strong),
    .entry_pos        (entry_pos),
    .pair_hit         (pair_hit),
    .pair_guard       (pair_guard),
    .pair_pos         (pair_pos),
    .pair_strong      (pair_strong),
    .evaluate         (evaluate),
    .joins            (joins),
    .edge_valid       ({edge_q[1].valid, edge_q[0].valid}),
    .edge_strong      ({edge_q[1].is_strong, edge_q[0].is_strong}),
    .edge_pos         ('{edge_q[0].pos, edge_q[1].pos}),
    .edge_aged        ({edge_q[1].aged, edge_q[0].aged}),
    .edge_chain_guards('{edge_q[0].chain_guards, edge_q[1].chain_guards})
);
