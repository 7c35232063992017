// Assertions of the register file: APB4 protocol at the slave and register-file invariants

module msh_regfile_chk
  import msh_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic     [APB_ADDR_W-1:0] paddr,
    input logic     [APB_DATA_W-1:0] pwdata,
    input logic     [           3:0] pstrb,
    input logic     [           2:0] pprot,
    input logic                      pready,
    input logic     [APB_DATA_W-1:0] prdata,
    input logic                      pslverr,
    input logic                      sym_boundary,
    input logic                      rx_stopped,
    input msh_cfg_t                  cfg,
    input logic                      sleep_request,
    input logic                      wake_request,
    input logic                      irq,
    input logic                      apb_access,
    input logic                      maps_hit,
    input logic                      access_error,
    input logic                      wiener_bank,
    input logic                      wiener_swap_pending,
    // transfer registered in the setup cycle
    input logic     [APB_ADDR_W-1:0] word_addr_q,
    input logic                      write_q,
    input logic     [APB_DATA_W-1:0] wdata_q,
    input logic     [           3:0] strb_q,
    input logic                      decode_hit,
    input logic                      cfg_hit,
    input logic                      status_hit,
    input logic                      map_wait
);

  logic apply_window;
  logic transfer_wait;

  assign apply_window  = sym_boundary || !cfg.run || rx_stopped;
  assign transfer_wait = psel && !pready;

  // Master side of APB4, checked so that a broken driver is not mistaken for a slave fault
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);
  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) transfer_wait |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pprot
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));
  a_enable_drops :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable);
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // Slave side of APB4
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);
  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);
  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {pready, pslverr, irq, sleep_request, wake_request}
  ));
  a_read_data_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      pready && !pwrite && !pslverr && !maps_hit |-> !$isunknown(
      prdata
  ));

  // Registers and refusals complete in the first access cycle, maps within two more when free
  a_register_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && (!maps_hit || access_error) |-> pready);
  a_map_waits :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      penable
  ) && apb_access && maps_hit && !access_error |-> !pready ##1 !pready);

  // Register-file invariants
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(sleep_request && wake_request));
  a_sleep_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) sleep_request |=> !sleep_request);
  a_wake_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wake_request |=> !wake_request);
  a_bank_at_apply :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      wiener_bank
  ) |-> $past(
      apply_window
  ));
  a_applied_at_apply :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(
      cfg.mode
  ) || $changed(
      cfg.carriers_8k
  ) || $changed(
      cfg.rate_nominal
  ) || $changed(
      cfg.freq_interp
  ) |-> $past(
      apply_window
  ));
  a_no_list_write_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && pwrite && maps_hit && !access_error && cfg.run
      |-> !(paddr >= MAP_CP_BASE && paddr < MAP_WIENER_BASE));

  // Slave handshake, also proven by formal-regfile: no completion in the clock after reset, and the
  // access phase serves the transfer on the bus
  logic running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  a_no_ready_after_reset :
  assert property (@(posedge clk) !running_q |-> !pready);
  a_access_decoded :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access |-> word_addr_q == {paddr[APB_ADDR_W-1:2], 2'b00} && write_q == pwrite
      && wdata_q == pwdata && strb_q == pstrb);

  c_map_wait :
  cover property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready [* 2]);
  c_error :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  // Cover points: each error response, a map access held by its consumer, the
  // interrupt both ways
  c_error_unmapped_read :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && !pwrite && !decode_hit);
  c_error_unmapped_write :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && pwrite && !decode_hit);
  c_error_status_write :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && status_hit);
  c_error_setting_refused :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && cfg_hit);
  c_error_map_refused :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr && maps_hit);
  c_map_wait_consumer :
  cover property (@(posedge clk) disable iff (!rst_n) map_wait);
  c_irq_rise :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(irq));
  c_irq_fall :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(irq));

endmodule

bind msh_regfile msh_regfile_chk u_msh_regfile_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pprot              (pprot),
    .pready             (pready),
    .prdata             (prdata),
    .pslverr            (pslverr),
    .sym_boundary       (sym_boundary),
    .rx_stopped         (rx_stopped),
    .cfg                (cfg),
    .sleep_request      (sleep_request),
    .wake_request       (wake_request),
    .irq                (irq),
    .apb_access         (apb_access),
    .maps_hit           (maps_hit),
    .access_error       (access_error),
    .wiener_bank        (wiener_bank),
    .wiener_swap_pending(wiener_swap_pending),
    .word_addr_q        (word_addr_q),
    .write_q            (write_q),
    .wdata_q            (wdata_q),
    .strb_q             (strb_q),
    .decode_hit         (decode_hit),
    .cfg_hit            (cfg_hit),
    .status_hit         (status_hit),
    .map_wait           (u_maps.start && !u_maps.granted)
);
