// Assertions of the carrier loop: the bin queue of the move rotation and the word product

module msh_sync_track_loop_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       bin_push,
    input logic       bin_pop,
    input logic [1:0] bin_write,
    input logic [1:0] bin_read,
    input logic       sym_start,
    input logic       word_product_valid
);

  logic [2:0] bin_level_q;

  // Entries in the queue, rebuilt from the pushes and pops alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_level_q <= '0;
    end else if (sym_start) begin
      bin_level_q <= '0;
    end else begin
      bin_level_q <= bin_level_q + 3'(bin_push) - 3'(bin_pop);
    end
  end

  // Every product from the store finds the bin of its pilot
  assert property (@(posedge clk) disable iff (!rst_n) bin_pop && !sym_start |-> bin_level_q != '0)
  else $error("store product without a queued bin");

  assert property (@(posedge clk) disable iff (!rst_n)
      bin_push && !bin_pop && !sym_start |-> bin_level_q < 3'd4)
  else $error("bin queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) 2'(bin_write - bin_read) == bin_level_q[1:0])
  else $error("bin queue pointers disagree with its level");

  assert property (@(posedge clk) disable iff (!rst_n) word_product_valid |=> !word_product_valid)
  else $error("word product valid longer than a pulse");

endmodule

bind msh_sync_track_loop msh_sync_track_loop_chk u_msh_sync_track_loop_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .bin_push          (bin_push),
    .bin_pop           (store_loop_valid),
    .bin_write         (bin_write_q),
    .bin_read          (bin_read_q),
    .sym_start         (seq_all_sym_start),
    .word_product_valid(word_product_valid)
);
