// Formal harness of the APB4 slave in the register file of the default build. The master keeps
// the APB4 rules whenever the reset was high in this clock and the one before, and every other
// input is free, including a transfer that is already in its access phase when the reset ends.

module msh_regfile_formal
  import msh_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             psel,
    input logic                             penable,
    input logic                             pwrite,
    input logic        [    APB_ADDR_W-1:0] paddr,
    input logic        [    APB_DATA_W-1:0] pwdata,
    input logic        [               3:0] pstrb,
    input logic        [               2:0] pprot,
    input logic                             sym_boundary,
    input logic                             rx_stopped,
    input logic                             track_reg_attempt,
    input msh_status_t                      status,
    input msh_event_t                       events,
    input logic        [ CP_MAP_ADDR_W-1:0] seq_map_cp_addr,
    input logic        [ CP_MAP_ADDR_W-1:0] track_map_cp_addr,
    input logic        [TPS_MAP_ADDR_W-1:0] seq_map_tps_addr,
    input logic        [TPS_MAP_ADDR_W-1:0] track_map_tps_addr,
    input logic        [ WIENER_ADDR_W-1:0] ce_map_wiener_addr
);

  logic                                              pready;
  logic             [    APB_DATA_W-1:0]             prdata;
  logic                                              pslverr;
  msh_cfg_t                                          cfg;
  msh_branch_mask_t                                  reg_track_branch_enable;
  logic                                              soft_reset;
  logic                                              sleep_request;
  logic                                              wake_request;
  logic                                              irq;
  logic             [     CAR_IDX_W-1:0]             map_seq_cp_data;
  logic             [     CAR_IDX_W-1:0]             map_track_cp_data;
  logic             [     CAR_IDX_W-1:0]             map_seq_tps_data;
  logic             [     CAR_IDX_W-1:0]             map_track_tps_data;
  logic             [        COEF_W-1:0]             map_ce_wiener_data;
  logic             [PREFILTER_TAPS-1:0][COEF_W-1:0] map_rsmp_coef;

  msh_regfile u_regfile (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .pready                 (pready),
      .prdata                 (prdata),
      .pslverr                (pslverr),
      .sym_boundary           (sym_boundary),
      .rx_stopped             (rx_stopped),
      .track_reg_attempt      (track_reg_attempt),
      .cfg                    (cfg),
      .reg_track_branch_enable(reg_track_branch_enable),
      .soft_reset             (soft_reset),
      .sleep_request          (sleep_request),
      .wake_request           (wake_request),
      .irq                    (irq),
      .status                 (status),
      .events                 (events),
      .seq_map_cp_addr        (seq_map_cp_addr),
      .map_seq_cp_data        (map_seq_cp_data),
      .track_map_cp_addr      (track_map_cp_addr),
      .map_track_cp_data      (map_track_cp_data),
      .seq_map_tps_addr       (seq_map_tps_addr),
      .map_seq_tps_data       (map_seq_tps_data),
      .track_map_tps_addr     (track_map_tps_addr),
      .map_track_tps_data     (map_track_tps_data),
      .ce_map_wiener_addr     (ce_map_wiener_addr),
      .map_ce_wiener_data     (map_ce_wiener_data),
      .map_rsmp_coef          (map_rsmp_coef)
  );

  // Reset in the first clock
  logic started_q = 1'b0;
  logic running_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    running_q <= rst_n;
  end

  // Previous clock of the bus
  logic                  psel_q;
  logic                  penable_q;
  logic                  pready_q;
  logic                  pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [           3:0] pstrb_q;
  logic [           2:0] pprot_q;

  always @(posedge clk) begin
    psel_q    <= psel;
    penable_q <= penable;
    pready_q  <= pready;
    pwrite_q  <= pwrite;
    paddr_q   <= paddr;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
    pprot_q   <= pprot;
  end

  logic bus_rules;

  assign bus_rules = started_q && running_q && rst_n;

  // APB4 master
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
    if (bus_rules) begin
      assume (!penable || psel);
      if (psel_q && !penable_q) begin
        assume (psel && penable);
      end
      if (psel_q && !pready_q) begin
        assume (psel && paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q
                && pstrb == pstrb_q && pprot == pprot_q);
      end
      if (psel_q && penable_q && !pready_q) begin
        assume (penable);
      end
      if (psel_q && penable_q && pready_q) begin
        assume (!penable);
      end
    end
  end

  always @(posedge clk) begin
    if (started_q) begin
      // PREADY and PSLVERR only in the access phase, PSLVERR only with PREADY
      a_ready_in_access : assert (!(pready && !(psel && penable)));
      a_error_with_ready : assert (!(pslverr && !pready));

      // No transfer completes in reset or in the clock after it
      a_no_ready_in_reset : assert (!(pready && !rst_n));
      a_no_ready_after_reset : assert (!(pready && !running_q));

      // The access decodes the transfer on the bus
      a_access_decoded :
      assert (!(u_regfile.apb_access && !(
          u_regfile.word_addr_q == {paddr[APB_ADDR_W-1:2], 2'b00}
          && u_regfile.write_q == pwrite && u_regfile.wdata_q == pwdata
          && u_regfile.strb_q == pstrb)));
    end
  end

endmodule
