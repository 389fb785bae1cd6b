// Back-to-back top-level testbench

`include "alp_defines.vh"

module alp_tb_top;

  import alp_channel_pkg::*;

  localparam int ENDS = 2;
  localparam int MASTER = 0;
  localparam int SLAVE = 1;
  localparam int ADC_BUS_W = `ALP_PAIRS * 2 * `ALP_ADC_W;
  localparam int DAC_BUS_W = `ALP_PAIRS * 2 * `ALP_DAC_W;
  localparam int PGA_BUS_W = `ALP_PAIRS * `ALP_PGA_W;
  localparam int PHASE_BUS_W = `ALP_PAIRS * `ALP_PHASE_W;
  localparam int SYM_BUS_W = `ALP_PAIRS * 2 * `ALP_SYM_W;
  localparam int SOFT_BUS_W = `ALP_PAIRS * 2 * `ALP_SOFT_W;

  // Register map
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_BUILD = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam logic [11:0] REG_TX_CTRL = 12'h014;
  localparam logic [11:0] REG_TX_PATTERN = 12'h018;
  localparam logic [11:0] REG_TX_SHAPE = 12'h01C;
  localparam logic [11:0] REG_T_QUIET = 12'h040;
  localparam logic [11:0] REG_T_W1 = 12'h044;
  localparam logic [11:0] REG_T_W2 = 12'h048;
  localparam logic [11:0] REG_T_W2SUB = 12'h04C;
  localparam logic [11:0] REG_T_W3 = 12'h050;
  localparam logic [11:0] REG_T_W4 = 12'h054;
  localparam logic [11:0] REG_T_READY = 12'h058;
  localparam logic [11:0] REG_SEQ_THRESH = 12'h060;
  localparam logic [11:0] REG_MSE_THRESH = 12'h064;
  localparam logic [11:0] REG_ENERGY_THRESH = 12'h068;
  localparam logic [11:0] REG_SNR_REQ = 12'h06C;
  localparam logic [11:0] REG_AGC = 12'h070;
  localparam logic [11:0] REG_FFE_INIT = 12'h074;
  localparam logic [11:0] REG_CANC = 12'h078;
  localparam logic [11:0] REG_GEAR0 = 12'h080;
  localparam logic [11:0] REG_GEAR_T0 = 12'h090;
  localparam logic [11:0] REG_GEAR_CTRL = 12'h09C;
  localparam logic [11:0] REG_FORCE = 12'h0A0;
  localparam logic [11:0] REG_LIVE_PGA = 12'h0C0;
  localparam logic [11:0] REG_LIVE_PHASE = 12'h0C4;
  localparam logic [11:0] REG_LIVE_FINE_AB = 12'h0C8;
  localparam logic [11:0] REG_LIVE_FINE_CD = 12'h0CC;
  localparam logic [11:0] REG_LIVE_FREQ = 12'h0D0;
  localparam logic [11:0] REG_HELD_PGA = 12'h0E0;
  localparam logic [11:0] REG_HELD_PHASE = 12'h0E4;
  localparam logic [11:0] REG_HELD_FINE_AB = 12'h0E8;
  localparam logic [11:0] REG_HELD_FINE_CD = 12'h0EC;
  localparam logic [11:0] REG_HELD_FREQ = 12'h0F0;
  localparam logic [11:0] REG_HELD_VALID = 12'h0F4;
  localparam logic [11:0] REG_STATUS = 12'h100;
  localparam logic [11:0] REG_PAIR_STATUS = 12'h104;
  localparam logic [11:0] REG_MSE_AB = 12'h108;
  localparam logic [11:0] REG_MSE_CD = 12'h10C;
  localparam logic [11:0] REG_SNR = 12'h110;
  localparam logic [11:0] REG_SNR_MARGIN = 12'h114;
  localparam logic [11:0] REG_CLIP_A = 12'h120;
  localparam logic [11:0] REG_ILLEGAL = 12'h130;
  localparam logic [11:0] REG_SAT_STATUS = 12'h134;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h140;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h144;
  localparam logic [11:0] REG_COEF_CMD = 12'h180;
  localparam logic [11:0] REG_COEF_STATUS = 12'h184;
  localparam logic [11:0] REG_COEF_ADDR = 12'h188;
  localparam logic [11:0] REG_COEF_DATA = 12'h18C;
  localparam logic [11:0] REG_BANK_VALID = 12'h190;
  localparam logic [11:0] REG_DIAG_CTRL = 12'h1C0;
  localparam logic [11:0] REG_DIAG_THRESH = 12'h1C4;
  localparam logic [11:0] REG_DIAG_RESULT = 12'h1C8;

  // Sequencer states from STATUS.STATE
  localparam int STATE_IDLE = 0;
  localparam int STATE_QUIET = 1;
  localparam int STATE_W1 = 3;
  localparam int STATE_W3 = 5;
  localparam int STATE_LINK = 8;

  // Coefficient operations
  localparam logic [1:0] OP_SNAPSHOT = 2'd1;
  localparam logic [1:0] OP_PRELOAD = 2'd2;

  // Clocks, resets and ports per end
  logic [ENDS-1:0] clk;
  logic [ENDS-1:0] core_rst_n;
  logic [ENDS-1:0] apb_rst_n;
  logic [ENDS-1:0] end_run;
  logic [ENDS-1:0] master_mode;
  int offset_ppb[ENDS];
  logic [ADC_BUS_W-1:0] afe_adc_sample[ENDS];
  logic [DAC_BUS_W-1:0] afe_dac_code[ENDS];
  logic [PGA_BUS_W-1:0] afe_pga_code[ENDS];
  logic [PHASE_BUS_W-1:0] afe_phase_code[ENDS];
  logic [SYM_BUS_W-1:0] s_pcs_tx_symbol[ENDS];
  logic [ENDS-1:0] s_pcs_tx_valid;
  logic [ENDS-1:0] s_pcs_tx_ready;
  logic [SYM_BUS_W-1:0] m_pcs_rx_symbol[ENDS];
  logic [SOFT_BUS_W-1:0] m_pcs_rx_soft[ENDS];
  logic [ENDS-1:0] m_pcs_rx_valid;
  logic [ENDS-1:0] link_up;
  logic [11:0] s_apb_paddr[ENDS];
  logic [ENDS-1:0] s_apb_psel;
  logic [ENDS-1:0] s_apb_penable;
  logic [ENDS-1:0] s_apb_pwrite;
  logic [31:0] s_apb_pwdata[ENDS];
  logic [31:0] s_apb_prdata[ENDS];
  logic [ENDS-1:0] s_apb_pready;
  logic [ENDS-1:0] s_apb_pslverr;
  logic [ENDS-1:0] irq;

  // Run state
  string test_name;
  string channel_folder;
  string log_file;
  int seed;
  int errors;
  longint max_cycles;
  longint cycles[ENDS];
  int log_handle;

  // Ends, converters and PCS models
  for (genvar e = 0; e < ENDS; e++) begin : g_end
    alp_top #(
        .BUILD_T(`ALP_BUILD_T_DEFAULT)
    ) u_top (
        .clk            (clk[e]),
        .core_rst_n     (core_rst_n[e]),
        .apb_rst_n      (apb_rst_n[e]),
        .afe_adc_sample (afe_adc_sample[e]),
        .afe_dac_code   (afe_dac_code[e]),
        .afe_pga_code   (afe_pga_code[e]),
        .afe_phase_code (afe_phase_code[e]),
        .s_pcs_tx_symbol(s_pcs_tx_symbol[e]),
        .s_pcs_tx_valid (s_pcs_tx_valid[e]),
        .s_pcs_tx_ready (s_pcs_tx_ready[e]),
        .m_pcs_rx_symbol(m_pcs_rx_symbol[e]),
        .m_pcs_rx_soft  (m_pcs_rx_soft[e]),
        .m_pcs_rx_valid (m_pcs_rx_valid[e]),
        .link_up        (link_up[e]),
        .s_apb_paddr    (s_apb_paddr[e]),
        .s_apb_psel     (s_apb_psel[e]),
        .s_apb_penable  (s_apb_penable[e]),
        .s_apb_pwrite   (s_apb_pwrite[e]),
        .s_apb_pwdata   (s_apb_pwdata[e]),
        .s_apb_prdata   (s_apb_prdata[e]),
        .s_apb_pready   (s_apb_pready[e]),
        .s_apb_pslverr  (s_apb_pslverr[e]),
        .irq            (irq[e])
    );

    alp_afe_model #(
        .END_INDEX(e),
        .START_FS     (1000000 + e * 5300000),
        .PEER_START_FS(1000000 + (1 - e) * 5300000)
    ) u_afe (
        .run           (end_run[e]),
        .master_mode   (master_mode[e]),
        .offset_ppb    (offset_ppb[e]),
        .clk           (clk[e]),
        .afe_dac_code  (afe_dac_code[e]),
        .afe_pga_code  (afe_pga_code[e]),
        .afe_phase_code(afe_phase_code[e]),
        .afe_adc_sample(afe_adc_sample[e])
    );

    alp_apb_bfm #(
        .NAME(e == MASTER ? "apb master" : "apb slave")
    ) u_apb (
        .clk    (clk[e]),
        .paddr  (s_apb_paddr[e]),
        .psel   (s_apb_psel[e]),
        .penable(s_apb_penable[e]),
        .pwrite (s_apb_pwrite[e]),
        .pwdata (s_apb_pwdata[e]),
        .prdata (s_apb_prdata[e]),
        .pready (s_apb_pready[e]),
        .pslverr(s_apb_pslverr[e])
    );

    alp_pcs_source #(
        .SEED(17 + e)
    ) u_pcs_source (
        .clk            (clk[e]),
        .s_pcs_tx_ready (s_pcs_tx_ready[e]),
        .s_pcs_tx_symbol(s_pcs_tx_symbol[e]),
        .s_pcs_tx_valid (s_pcs_tx_valid[e])
    );

    // Check what this end receives against what the other end sent
    alp_pcs_checker #(
        .NAME(e == MASTER ? "pcs slave to master" : "pcs master to slave")
    ) u_pcs_checker (
        .tx_clk   (clk[1-e]),
        .tx_symbol(s_pcs_tx_symbol[1-e]),
        .tx_valid (s_pcs_tx_valid[1-e]),
        .tx_ready (s_pcs_tx_ready[1-e]),
        .rx_clk   (clk[e]),
        .rx_symbol(m_pcs_rx_symbol[e]),
        .rx_valid (m_pcs_rx_valid[e])
    );

    // Check the phase code steps of every end in every test
    alp_phase_step_check u_phase_step_check (
        .clk           (clk[e]),
        .core_rst_n    (core_rst_n[e]),
        .apb_rst_n     (apb_rst_n[e]),
        .afe_phase_code(afe_phase_code[e])
    );

    // Count clocks and log the ports for replay
    always @(posedge clk[e]) begin
      cycles[e] <= cycles[e] + 1;
      if (log_handle != 0) begin
        $fdisplay(log_handle, "c %0d %0d %0d %0d %020x %016x %05x %07x %06x %0d %0d %06x %0d", e,
                  cycles[e], core_rst_n[e], apb_rst_n[e], afe_adc_sample[e], afe_dac_code[e],
                  afe_pga_code[e], afe_phase_code[e], s_pcs_tx_symbol[e], s_pcs_tx_valid[e],
                  s_pcs_tx_ready[e], m_pcs_rx_symbol[e], m_pcs_rx_valid[e]);
        if (s_apb_psel[e] && !s_apb_penable[e] && s_apb_pwrite[e]) begin
          $fdisplay(log_handle, "w %0d %0d %03x %08x", e, cycles[e], s_apb_paddr[e],
                    s_apb_pwdata[e]);
        end
      end
    end
  end

  // Attach the port checkers to both ends
  bind alp_top alp_apb_check u_apb_check (
      .clk      (clk),
      .apb_rst_n(apb_rst_n),
      .paddr    (s_apb_paddr),
      .psel     (s_apb_psel),
      .penable  (s_apb_penable),
      .pwrite   (s_apb_pwrite),
      .pwdata   (s_apb_pwdata),
      .pready   (s_apb_pready),
      .pslverr  (s_apb_pslverr)
  );

  bind alp_top alp_pcs_check u_pcs_check (
      .clk            (clk),
      .core_rst_n     (core_rst_n),
      .apb_rst_n      (apb_rst_n),
      .s_pcs_tx_symbol(s_pcs_tx_symbol),
      .s_pcs_tx_valid (s_pcs_tx_valid),
      .s_pcs_tx_ready (s_pcs_tx_ready),
      .m_pcs_rx_symbol(m_pcs_rx_symbol),
      .m_pcs_rx_valid (m_pcs_rx_valid),
      .link_up        (link_up),
      .afe_dac_code   (afe_dac_code),
      .afe_pga_code   (afe_pga_code),
      .afe_phase_code (afe_phase_code)
  );

  // 100BASE-TX far end in place of the slave end, and the symbol comparisons of pair A's stream
  bit fx_run = 1'b0;
  int fx_offset_ppb = 0;
  logic fx_clk;
  int fx_even;
  int fx_odd;
  logic fx_valid;
  int core_tx_even[ENDS];
  int core_tx_odd[ENDS];

  alp_fx_source #(
      .END_INDEX(SLAVE),
      .PAIR     (0)
  ) u_fx_source (
      .run       (fx_run),
      .offset_ppb(fx_offset_ppb),
      .clk       (fx_clk),
      .level_even(fx_even),
      .level_odd (fx_odd),
      .valid     (fx_valid)
  );

  // Take the pair A symbols that each end puts on the line
  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      core_tx_even[e] = (s_pcs_tx_valid[e] && s_pcs_tx_ready[e]) ?
          int'($signed(s_pcs_tx_symbol[e][`ALP_SYM_W-1:0])) : 0;
      core_tx_odd[e] = (s_pcs_tx_valid[e] && s_pcs_tx_ready[e]) ?
          int'($signed(s_pcs_tx_symbol[e][2*`ALP_SYM_W-1:`ALP_SYM_W])) : 0;
    end
  end

  alp_fx_compare #(
      .NAME("100BASE-TX far end to master end")
  ) u_fx_compare_far (
      .tx_clk  (fx_clk),
      .tx_even (fx_even),
      .tx_odd  (fx_odd),
      .tx_valid(fx_valid),
      .rx_clk  (clk[MASTER]),
      .rx_even (m_pcs_rx_symbol[MASTER][`ALP_SYM_W-1:0]),
      .rx_odd  (m_pcs_rx_symbol[MASTER][2*`ALP_SYM_W-1:`ALP_SYM_W]),
      .rx_valid(m_pcs_rx_valid[MASTER])
  );

  alp_fx_compare #(
      .NAME("100BASE-TX master to slave")
  ) u_fx_compare_to_slave (
      .tx_clk  (clk[MASTER]),
      .tx_even (core_tx_even[MASTER]),
      .tx_odd  (core_tx_odd[MASTER]),
      .tx_valid(1'b1),
      .rx_clk  (clk[SLAVE]),
      .rx_even (m_pcs_rx_symbol[SLAVE][`ALP_SYM_W-1:0]),
      .rx_odd  (m_pcs_rx_symbol[SLAVE][2*`ALP_SYM_W-1:`ALP_SYM_W]),
      .rx_valid(m_pcs_rx_valid[SLAVE])
  );

  alp_fx_compare #(
      .NAME("100BASE-TX slave to master")
  ) u_fx_compare_to_master (
      .tx_clk  (clk[SLAVE]),
      .tx_even (core_tx_even[SLAVE]),
      .tx_odd  (core_tx_odd[SLAVE]),
      .tx_valid(1'b1),
      .rx_clk  (clk[MASTER]),
      .rx_even (m_pcs_rx_symbol[MASTER][`ALP_SYM_W-1:0]),
      .rx_odd  (m_pcs_rx_symbol[MASTER][2*`ALP_SYM_W-1:`ALP_SYM_W]),
      .rx_valid(m_pcs_rx_valid[MASTER])
  );

  // Phase step checker driven by its own self-test, counting instead of reporting
  logic phase_selftest_rst_n;
  logic phase_selftest_apb_rst_n;
  logic [PHASE_BUS_W-1:0] phase_selftest_code;

  alp_phase_step_check #(
      .REPORT(1'b0)
  ) u_phase_step_selftest (
      .clk           (clk[MASTER]),
      .core_rst_n    (phase_selftest_rst_n),
      .apb_rst_n     (phase_selftest_apb_rst_n),
      .afe_phase_code(phase_selftest_code)
  );

`ifdef ALP_PROBE
  // Probe log of the replay
  alp_probe_log #(
      .ENDS(ENDS)
  ) u_probe_log (
      .clk           (clk),
      .core_rst_n    (core_rst_n),
      .afe_phase_code(afe_phase_code),
      .m_pcs_rx_valid(m_pcs_rx_valid),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_pwdata  (s_apb_pwdata)
  );
`endif

  `include "alp_tb_tasks.svh"
  `include "tb_regs.svh"
  `include "tb_resets.svh"
  `include "tb_echo.svh"
  `include "tb_b2b.svh"
  `include "tb_replay.svh"
  `include "tb_diag.svh"
  `include "tb_loopback.svh"
  `include "tb_patterns.svh"
  `include "tb_diag_mse.svh"
  `include "tb_irq.svh"
  `include "tb_deskew.svh"
  `include "tb_fx.svh"
  `include "tb_robust.svh"
  `include "tb_corner.svh"
  `include "tb_echo_snapshot.svh"
  `include "tb_checker_cases.svh"
  `include "tb_acq_cases.svh"
  `include "tb_seq_cases.svh"
  `include "tb_anchor.svh"
  `include "tb_seq_restart_cases.svh"
  `include "tb_seq_quiet_clear_cases.svh"

  // Select and run one test
  initial begin
    $assertoff;
    errors = 0;
    log_handle = 0;
    cycles[MASTER] = 0;
    cycles[SLAVE] = 0;
    core_rst_n = '0;
    apb_rst_n = '0;
    master_mode = 2'b01;
    end_run = 2'b11;
    phase_selftest_rst_n = 1'b0;
    phase_selftest_apb_rst_n = 1'b0;
    phase_selftest_code = '0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "tb_regs";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("channel=%s", channel_folder)) begin
      channel_folder = "dv/tests/cases/long_100m";
    end
    if (!$value$plusargs("ppb_master=%d", offset_ppb[MASTER])) begin
      offset_ppb[MASTER] = 0;
    end
    if (!$value$plusargs("ppb_slave=%d", offset_ppb[SLAVE])) begin
      offset_ppb[SLAVE] = 0;
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = 200000;
    end
    if ($value$plusargs("log=%s", log_file)) begin
      log_handle = $fopen(log_file, "w");
    end
    void'($urandom(seed));
    $display("%s: seed %0d, channel %s, master %0d ppb, slave %0d ppb, watchdog %0d clocks",
             test_name, seed, channel_folder, offset_ppb[MASTER], offset_ppb[SLAVE], max_cycles);
    if (alp_channel_open(channel_folder, seed, 1.0) != 0) begin
      $display("FAIL: %s cannot open channel %s", test_name, channel_folder);
      $finish;
    end
    set_pair_delays();

    // Stop the slave's clock where a test needs one end only
    if (test_name.substr(0, 2) == "tb_") begin
      end_run[SLAVE] = 1'b0;
    end

    case (test_name)
      "tb_regs": test_regs();
      "tb_reset_core_traffic": test_reset_traffic(1'b1);
      "tb_reset_apb_traffic": test_reset_traffic(1'b0);
      "tb_reset_during_snapshot": test_reset_during_operation(OP_SNAPSHOT);
      "tb_reset_during_preload": test_reset_during_operation(OP_PRELOAD);
      "tb_echo_target": test_echo_target();
      "tb_diag_fault": test_diag_fault();
      "top_b2b_short_5m": test_b2b_link(1'b0);
      "top_b2b_long_100m": test_b2b_link(1'b0);
      "top_b2b_long_100m_refl": test_b2b_link(1'b0);
      "top_b2b_master_last": test_b2b_ready_order(MASTER);
      "top_b2b_slave_last": test_b2b_ready_order(SLAVE);
      "top_b2b_short_reset": test_b2b_link(1'b1);
      "top_b2b_long_100m_p200": test_b2b_acq();
      "replay_frozen": test_frozen();
      "tb_loopback", "tb_loopback_t": test_loopback(1'b0);
      "tb_loopback_100tx": test_loopback(1'b1);
      "tb_tx_patterns", "tb_tx_patterns_t": test_tx_patterns();
      "top_diag_mse_energy": test_diag_mse_energy();
      "top_irq_sources", "top_irq_sources_t": test_irq_sources();
      "top_deskew_skew8": test_deskew_link(8);
      "top_deskew_skew9": test_deskew_link(9);
      "top_100tx_p100", "top_100tx_m100", "top_100tx_blw", "top_100tx_blw_link": test_fx_receive();
      "top_100tx_b2b": test_fx_b2b();
      "tb_phase_step_check": test_phase_step_check();
      "top_reset_slave_code": test_reset_slave_code();
      "top_channel_hooks": test_channel_hooks();
      "top_robust": test_robust_link();
      "top_corner_agc_clip": test_corner_agc_clip();
      "tb_corner_snapshot": test_corner_snapshot();
      "tb_echo_snapshot": test_echo_snapshot();
      "top_corner_link_mse": test_corner_link_mse();
      "tb_checker_core_reset_one": test_checker_core_reset_one();
      "tb_checker_power_up_one": test_checker_power_up_one();
      "tb_checker_reset_in_clear": test_checker_reset_in_clear();
      "tb_checker_force_release": test_checker_force_release();
      "tb_checker_restart_in_quiet": test_checker_restart_in_quiet();
      "tb_checker_timer_lowered": test_checker_timer_lowered();
      "tb_checker_diag_manual": test_checker_diag_manual();
      "tb_checker_manual_in_w3": test_checker_manual_in_w3();
      "top_checker_fx_leave": test_checker_fx_leave();
      "top_checker_loopback_inv": test_checker_loopback_inv();
      "tb_acq_link_off_in_clear": test_acq_link_off_in_clear();
      "tb_acq_held_restart_in_clear": test_acq_held_restart();
      "tb_acq_role_change", "tb_acq_role_change_t": test_acq_role_change();
      "top_acq_rx_pair_change_t": test_acq_rx_pair_change();
      "tb_seq_diag_refused_100tx": test_seq_diag_refused_100tx();
      "tb_seq_link_off_in_clear": test_seq_link_off_in_clear();
      "tb_seq_diag_apb_reset": test_seq_diag_apb_reset();
      "top_seq_held_apb_reset": test_seq_held_apb_reset();
      "top_anchor_frac_delay_p0", "top_anchor_frac_delay_p200", "top_anchor_frac_delay_m200",
          "top_anchor_frac_delay_shorter_p0":
      test_anchor_link();
      "tb_seq_restart_in_quiet_clear": test_seq_restart_in_quiet_clear();
      "tb_seq_restart_in_loaded_quiet": test_seq_restart_in_loaded_quiet();
      "top_seq_held_after_100tx": test_seq_held_after_100tx();
      "tb_seq_mode_set_in_quiet_clear": test_seq_mode_set_in_quiet_clear();
      "tb_seq_mode_cleared_in_quiet_clear": test_seq_mode_cleared_in_quiet_clear();
      "tb_seq_apb_reset_in_loaded_quiet", "tb_seq_apb_reset_in_loaded_quiet_t": test_seq_apb_reset_in_loaded_quiet();
      default: begin
        $display("FAIL: unknown test %s", test_name);
        errors++;
      end
    endcase
    finish_test();
  end

  // Stop a hung test
  always @(posedge clk[MASTER]) begin
    if (cycles[MASTER] > max_cycles) begin
      $display("FAIL: %s watchdog expired after %0d clocks", test_name, cycles[MASTER]);
      $finish;
    end
  end

endmodule
