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

// =============================================================================
// Range checks against the access
// =============================================================================

// Every check on the PMP port must be one that the interface specification
// defines for a load or store. The checks are logged as they come and matched
// when the reference model executes the access, because only then is the
// state at its issue known. The checks of one access come in order, but those
// of a younger access may come between them. A fault-only-first load past
// element 0 can no longer trap, so it may be acknowledged before its last
// checks, which are matched as they come. A check of the same kind made after
// the acceptance of a removed load or store, or within two cycles of the
// removal, may belong to it, so it may go unmatched. Every other check must
// match an access.
class chv_tb_pmp_checker;

  localparam int REMOVAL_SLACK = 2;

  // Checks of later elements follow the failing one within a few cycles
  localparam int EXTRA_WINDOW  = 8;

  typedef struct {
    int        cycle;
    bit [31:0] addr;
    bit [31:0] len;
    bit        write;
    bit        loose;
  } check_t;

  typedef struct {
    string         where;
    chv_ref_access access;
    int            accept;
    int            position;
    int            extra;
    int            last;
  } open_t;

  virtual chv_tb_if vif;
  check_t           log[$];
  open_t            open_loads[$];
  bit               trace;
  int               loose_until;
  int               errors;
  int unsigned      matched;

  function new(virtual chv_tb_if vif);
    this.vif = vif;
    trace    = $test$plusargs("PMP_TRACE");
    reset();
  endfunction

  function void reset();
    log.delete();
    open_loads.delete();
    loose_until = -1;
  endfunction

  function void fail(string message);
    errors++;
    $error("pmp: %s", message);
  endfunction

  function void sample(int cycle);
    check_t check;
    if (vif.pmp_valid !== 1'b1) return;
    check.cycle = cycle;
    check.addr  = vif.pmp_addr;
    check.len   = vif.pmp_len;
    check.write = vif.pmp_write;
    check.loose = cycle <= loose_until;
    log.push_back(check);
    if (trace) begin
      $display("pmp: cycle %0d %s check of %0d bytes at %h, allow %b", cycle, check.write ? "store" : "load",
               check.len, check.addr, vif.pmp_allow);
    end
    foreach (open_loads[k]) advance(open_loads[k]);
    while (open_loads.size() > 0 && open_loads[0].position >= open_loads[0].access.check_addr.size() &&
           (open_loads[0].extra >= open_loads[0].access.extra_addr.size() ||
            cycle > open_loads[0].last + EXTRA_WINDOW)) begin
      void'(open_loads.pop_front());
    end
  endfunction

  // Instructions were removed in this cycle, the oldest removed load accepted
  // in cycle first_load and the oldest removed store in first_store, -1 for
  // none. A removal of anything else excuses no check.
  function void removal(int cycle, int first_load, int first_store);
    if (first_load < 0 && first_store < 0) return;
    foreach (log[k]) begin
      int first = log[k].write ? first_store : first_load;
      if (first >= 0 && log[k].cycle > first) log[k].loose = 1'b1;
    end
    loose_until = cycle + REMOVAL_SLACK;
  endfunction

  static function bit same(check_t check, chv_ref_access access, int position);
    return check.addr == access.check_addr[position] && check.len == access.check_len[position] &&
           check.write == access.write;
  endfunction

  // A check of a later element after the failing one
  static function int extra_of(check_t check, chv_ref_access access, int from);
    if (check.write != access.write || check.len != access.width) return -1;
    for (int e = from; e < access.extra_addr.size(); e++) begin
      if (check.addr == access.extra_addr[e]) return e;
    end
    return -1;
  endfunction

  // Takes the checks of one access off the log, in order
  function void advance(ref open_t item);
    int k = 0;
    int e;
    while (k < log.size() && (item.position < item.access.check_addr.size() ||
                              item.extra < item.access.extra_addr.size())) begin
      e = (item.position > 0) ? extra_of(log[k], item.access, item.extra) : -1;
      if (log[k].cycle <= item.accept) begin
        k++;
      end else if (item.position < item.access.check_addr.size() && same(log[k], item.access, item.position)) begin
        item.last = log[k].cycle;
        log.delete(k);
        item.position++;
        matched++;
      end else if (item.position == item.access.check_addr.size() && e >= 0 &&
                   log[k].cycle <= item.last + EXTRA_WINDOW) begin
        log.delete(k);
        item.extra = e + 1;
        matched++;
      end else begin
        k++;
      end
    end
  endfunction

  // An access accepted in cycle accept is executed by the model. A check
  // older than the access matches nothing that is still to come.
  function void match(string where, chv_ref_access access, int accept, bit trapped);
    open_t item;
    int    needed;

    item.where    = where;
    item.access   = access;
    item.accept   = accept;
    item.position = 0;
    item.extra    = 0;
    item.last     = accept;
    if (access.valid) begin
      needed = access.checks_optional ? 0 : access.check_addr.size();
      advance(item);
      if (access.fault_first && !trapped && (item.position < access.check_addr.size() ||
                                             item.extra < access.extra_addr.size())) begin
        open_loads.push_back(item);
      end else if (item.position < needed) begin
        fail($sformatf("%s: check %0d of %0d bytes at %h for a %s not seen", where, item.position,
                       access.check_len[item.position], access.check_addr[item.position],
                       access.write ? "store" : "load"));
      end
    end

    while (log.size() > 0 && log[0].cycle <= accept) begin
      if (!log[0].loose) begin
        fail($sformatf("%s check of %0d bytes at %h (cycle %0d) matches no access",
                       log[0].write ? "store" : "load", log[0].len, log[0].addr, log[0].cycle));
      end
      void'(log.pop_front());
    end
  endfunction

  // Checks left over at the end matched no access
  function void finish();
    foreach (open_loads[k]) begin
      if (!open_loads[k].access.checks_optional &&
          open_loads[k].position < open_loads[k].access.check_addr.size()) begin
        fail($sformatf("%s: check %0d of %0d bytes at %h not seen by the end", open_loads[k].where,
                       open_loads[k].position, open_loads[k].access.check_len[open_loads[k].position],
                       open_loads[k].access.check_addr[open_loads[k].position]));
      end
    end
    foreach (log[k]) begin
      if (!log[k].loose) begin
        fail($sformatf("%s check of %0d bytes at %h (cycle %0d) matches no access",
                       log[k].write ? "store" : "load", log[k].len, log[k].addr, log[k].cycle));
      end
    end
    reset();
  endfunction

endclass
