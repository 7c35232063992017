// Assertions of the symbol window, bound into msh_window

module msh_window_chk
  import msh_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         win_fft_we,
    input logic        [FFT_ADDR_W-1:0] win_fft_addr,
    input logic                         win_all_boundary,
    input logic                         win_ft_move_ack,
    input logic                         win_reg_move,
    input logic                         win_reg_clamp,
    input logic                         ft_win_move_valid,
    input msh_move_t                    ft_win_move,
    input logic                         track_win_enable,
    input logic                         track_win_load,
    input logic                         track_win_count_load,
    input logic        [ WIN_POS_W-1:0] win_pos_q,
    input logic        [FFT_ADDR_W-1:0] last_index_q,
    input logic                         boundary_s2_q,
    input logic                         ft_win_place,
    input logic signed [MAX_FFT_LOG2:0] ft_win_place_move
);

  logic                  writing_q;
  logic [FFT_ADDR_W-1:0] previous_addr_q;
  logic                  complete_q;
  logic                  restarted_q;

  // Fill sequence of the current window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing_q       <= 1'b0;
      previous_addr_q <= '0;
      complete_q      <= 1'b0;
    end else begin
      // A load drops the window in progress, including a write in its own clock
      if (!track_win_enable || track_win_load) begin
        writing_q <= 1'b0;
      end else if (win_fft_we) begin
        writing_q <= (win_fft_addr != last_index_q);
      end
      if (win_fft_we) begin
        previous_addr_q <= win_fft_addr;
      end
      complete_q <= win_fft_we && (win_fft_addr == last_index_q);
    end
  end

  // No boundary yet since the last load or stop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restarted_q <= 1'b1;
    end else if (!track_win_enable || track_win_load) begin
      restarted_q <= 1'b1;
    end else if (win_all_boundary) begin
      restarted_q <= 1'b0;
    end
  end

  // Addresses strictly increase from 0 within a window
  property p_fill_order;
    @(posedge clk) disable iff (!rst_n)
      win_fft_we |-> (writing_q ? (win_fft_addr == previous_addr_q + 1'b1) : (win_fft_addr == '0));
  endproperty
  a_fill_order :
  assert property (p_fill_order)
  else $error("fill address out of order");

  // One boundary, right after the last write of each window
  property p_boundary_after_last;
    @(posedge clk) disable iff (!rst_n) win_all_boundary |-> complete_q;
  endproperty
  a_boundary_after_last :
  assert property (p_boundary_after_last)
  else $error("boundary without a completed window");

  property p_boundary_once;
    @(posedge clk) disable iff (!rst_n) win_all_boundary |=> !win_all_boundary;
  endproperty
  a_boundary_once :
  assert property (p_boundary_once)
  else $error("boundary longer than one clock");

  property p_last_gives_boundary;
    @(posedge clk) disable iff (!rst_n)
      win_fft_we && (win_fft_addr == last_index_q) |=> win_all_boundary;
  endproperty
  a_last_gives_boundary :
  assert property (p_last_gives_boundary)
  else $error("completed window without a boundary");

  // Moves are taken only with the last write of a window
  property p_move_at_boundary;
    @(posedge clk) disable iff (!rst_n)
      win_ft_move_ack |-> win_fft_we && (win_fft_addr == last_index_q) && boundary_s2_q;
  endproperty
  a_move_at_boundary :
  assert property (p_move_at_boundary)
  else $error("move taken away from a boundary");

  property p_ack_for_request;
    @(posedge clk) disable iff (!rst_n) win_ft_move_ack |-> $past(
        ft_win_move_valid
    );
  endproperty
  a_ack_for_request :
  assert property (p_ack_for_request)
  else $error("move acknowledged without a request");

  property p_move_event;
    @(posedge clk) disable iff (!rst_n) win_reg_move == win_ft_move_ack;
  endproperty
  a_move_event :
  assert property (p_move_event)
  else $error("move event differs from the acknowledge");

  property p_clamp_with_move;
    @(posedge clk) disable iff (!rst_n) win_reg_clamp |-> win_reg_move;
  endproperty
  a_clamp_with_move :
  assert property (p_clamp_with_move)
  else $error("clamp event without a move");

  // The position changes only with a counted move or a load
  property p_position_counted;
    @(posedge clk) disable iff (!rst_n) !$stable(
        win_pos_q
    ) |-> win_reg_move || $past(
        track_win_count_load
    );
  endproperty
  a_position_counted :
  assert property (p_position_counted)
  else $error("window position changed without a counted move or a load");

  // A request from before a restart is never taken
  property p_no_move_after_restart;
    @(posedge clk) disable iff (!rst_n) win_ft_move_ack |-> !restarted_q;
  endproperty
  a_no_move_after_restart :
  assert property (p_no_move_after_restart)
  else $error("move taken in the first window after a load or stop");

  // A request is held, unchanged, until it is acknowledged; the requester may withdraw it only
  // in the clock of a boundary
  property p_request_held;
    @(posedge clk) disable iff (!rst_n)
      ft_win_move_valid && !win_ft_move_ack && !win_all_boundary |=> ft_win_move_valid && $stable(
        ft_win_move
    );
  endproperty
  a_request_held :
  assert property (p_request_held)
  else $error("move request dropped or changed before its acknowledge");

  // Cover points: moves of both signs, placements of both signs, clamped at either bound
  c_move_later :
  cover property (@(posedge clk) disable iff (!rst_n)
      win_ft_move_ack && !ft_win_place && ft_win_move > 0);
  c_move_earlier :
  cover property (@(posedge clk) disable iff (!rst_n)
      win_ft_move_ack && !ft_win_place && ft_win_move < 0);
  c_place_later :
  cover property (@(posedge clk) disable iff (!rst_n)
      win_ft_move_ack && ft_win_place && ft_win_place_move > 0);
  c_place_earlier :
  cover property (@(posedge clk) disable iff (!rst_n)
      win_ft_move_ack && ft_win_place && ft_win_place_move < 0);
  c_clamp_later :
  cover property (@(posedge clk) disable iff (!rst_n) win_reg_clamp && ft_win_move > 0);
  c_clamp_earlier :
  cover property (@(posedge clk) disable iff (!rst_n) win_reg_clamp && ft_win_move < 0);

endmodule

bind msh_window msh_window_chk u_msh_window_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .win_fft_we          (win_fft_we),
    .win_fft_addr        (win_fft_addr),
    .win_all_boundary    (win_all_boundary),
    .win_ft_move_ack     (win_ft_move_ack),
    .win_reg_move        (win_reg_move),
    .win_reg_clamp       (win_reg_clamp),
    .ft_win_move_valid   (ft_win_move_valid),
    .ft_win_move         (ft_win_move),
    .track_win_enable    (track_win_enable),
    .track_win_load      (track_win_load),
    .track_win_count_load(track_win_count_load),
    .win_pos_q           (win_pos_q),
    .last_index_q        (last_index_q),
    .boundary_s2_q       (boundary_s2_q),
    .ft_win_place        (ft_win_place),
    .ft_win_place_move   (ft_win_place_move)
);
