// Assertions of the acquisition correlators, bound into msh_acq_corr

module msh_acq_corr_chk #(
    parameter int STAGES = 13
) (
    input logic              clk,
    input logic              rst_n,
    input logic              accept,
    input logic              overflow,
    input logic [STAGES-1:1] stage_q,
    input logic              sample_ram_en,
    input logic              sample_ram_we,
    input logic              guard_ring_en,
    input logic              guard_ring_we,
    input logic              lane_valid
);

  // The input queue never overflows at the resampler's rates
  property p_no_overflow;
    @(posedge clk) disable iff (!rst_n) !overflow;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow)
  else $error("acquisition input queue overflow");

  // Samples enter the schedule at least six clocks apart, so no RAM sees two accesses in a clock
  property p_issue_spacing;
    @(posedge clk) disable iff (!rst_n) accept |=> !accept [* 5];
  endproperty
  a_issue_spacing :
  assert property (p_issue_spacing)
  else $error("samples issued closer than six clocks");

  // One access per clock on each single-port RAM: reads and the write never share a slot
  property p_sample_ram_slots;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        stage_q[4:1]
    );
  endproperty
  a_sample_ram_slots :
  assert property (p_sample_ram_slots)
  else $error("sample delay slots overlap");

  property p_guard_ring_slots;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {stage_q[8], stage_q[6:3]}
    );
  endproperty
  a_guard_ring_slots :
  assert property (p_guard_ring_slots)
  else $error("guard ring slots overlap");

  property p_sample_write_slot;
    @(posedge clk) disable iff (!rst_n) sample_ram_we |-> sample_ram_en && stage_q[4];
  endproperty
  a_sample_write_slot :
  assert property (p_sample_write_slot)
  else $error("sample delay written outside its slot");

  property p_guard_write_slot;
    @(posedge clk) disable iff (!rst_n) guard_ring_we |-> guard_ring_en && stage_q[8];
  endproperty
  a_guard_write_slot :
  assert property (p_guard_write_slot)
  else $error("guard ring written outside its slot");

  property p_lane_slots;
    @(posedge clk) disable iff (!rst_n) lane_valid |-> $past(
        |stage_q[12:9]
    );
  endproperty
  a_lane_slots :
  assert property (p_lane_slots)
  else $error("lane entry outside s9..s12");

endmodule

bind msh_acq_corr msh_acq_corr_chk #(
    .STAGES(STAGES)
) u_msh_acq_corr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .accept       (accept),
    .overflow     (overflow),
    .stage_q      (stage_q),
    .sample_ram_en(sample_ram_en),
    .sample_ram_we(sample_ram_we),
    .guard_ring_en(guard_ring_en),
    .guard_ring_we(guard_ring_we),
    .lane_valid   (lane_valid)
);
