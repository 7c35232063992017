// Assertions of the reset synchronizer

module msh_reset_sync_chk #(
    parameter int STAGES = 2
) (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out
);

  // Clock edges seen since the input last rose, counted from an asynchronous clear, because a
  // reset pulse between two edges is invisible to sampled properties
  int unsigned released_edges_q;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      released_edges_q <= 0;
    end else if (released_edges_q < STAGES) begin
      released_edges_q <= released_edges_q + 1;
    end
  end

  a_assert_with_input :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);
  a_release_after_stages :
  assert property (@(posedge clk) rst_n_out == (released_edges_q == STAGES));
  a_no_early_release :
  assert property (@(posedge clk) rst_n_out |-> $past(rst_n_in, STAGES) && $past(rst_n_in, 1));

endmodule

bind msh_reset_sync msh_reset_sync_chk #(.STAGES(STAGES)) u_msh_reset_sync_chk (.*);
