// Assertions of one branch's correlators, bound into msh_acq_branch

module msh_acq_branch_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [6:1] sched_stage,
    input logic       sched_stage_write,
    input logic       sample_ram_en,
    input logic       sample_ram_we,
    input logic       guard_ring_en,
    input logic       guard_ring_we
);

  // One access per clock on each single-port RAM: reads and the write never share a slot
  property p_sample_ram_slots;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        sched_stage[4:1]
    );
  endproperty
  a_sample_ram_slots :
  assert property (p_sample_ram_slots)
  else $error("sample delay slots overlap");

  property p_guard_ring_slots;
    @(posedge clk) disable iff (!rst_n) $onehot0(
        {sched_stage_write, sched_stage[6:3]}
    );
  endproperty
  a_guard_ring_slots :
  assert property (p_guard_ring_slots)
  else $error("guard ring slots overlap");

  property p_sample_write_slot;
    @(posedge clk) disable iff (!rst_n) sample_ram_we |-> sample_ram_en && sched_stage[4];
  endproperty
  a_sample_write_slot :
  assert property (p_sample_write_slot)
  else $error("sample delay written outside its slot");

  property p_guard_write_slot;
    @(posedge clk) disable iff (!rst_n) guard_ring_we |-> guard_ring_en && sched_stage_write;
  endproperty
  a_guard_write_slot :
  assert property (p_guard_write_slot)
  else $error("guard ring written outside its slot");

endmodule

bind msh_acq_branch msh_acq_branch_chk u_msh_acq_branch_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sched_stage      (sched_stage[6:1]),
    .sched_stage_write(sched_stage[8]),
    .sample_ram_en    (sample_ram_en),
    .sample_ram_we    (sample_ram_we),
    .guard_ring_en    (guard_ring_en),
    .guard_ring_we    (guard_ring_we)
);
