// =============================================================================
// chv_tb_pmp.svh : PMP deny regions and check monitor
// =============================================================================

class chv_tb_pmp;

  virtual chv_tb_if vif;
  chv_tb_cfg        cfg;
  chv_tb_meter      meter;

  function new(virtual chv_tb_if vif, chv_tb_cfg cfg, chv_tb_meter meter);
    this.vif   = vif;
    this.cfg   = cfg;
    this.meter = meter;
    for (int r = 0; r < 2; r++) begin
      vif.pmp_deny_en[r] = cfg.deny_enable[r];
      vif.pmp_deny_lo[r] = cfg.deny_lo[r];
      vif.pmp_deny_hi[r] = cfg.deny_hi[r];
    end
  endfunction

  function void apply(chv_ref_model model);
    for (int r = 0; r < 2; r++) begin
      if (cfg.deny_enable[r]) model.set_pmp_deny(cfg.deny_lo[r], cfg.deny_hi[r]);
    end
  endfunction

  function void sample();
    if (vif.pmp_valid === 1'b1) begin
      meter.count_pmp_checks++;
      if (!vif.pmp_allow) meter.count_pmp_denied++;
    end
  endfunction

endclass
