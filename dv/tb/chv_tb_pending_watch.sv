// =============================================================================
// chv_tb_pending_watch.sv : pending-access outputs against accepted accesses
// =============================================================================

module chv_tb_pending_watch (
  chv_tb_if tb
);

  localparam int MESSAGES_MAX = 20;

  typedef struct {
    bit [4:0] tag;
    int       accept_cycle;
    bit       access;
    bit       store;
  } entry_t;

  // ===========================================================================
  // State
  // ===========================================================================

  bit     enable;
  int     cycle;
  int     faults;
  int     checked_accesses;
  int     checked_traps;

  // Accepted instructions in order, until acknowledged or removed
  entry_t live[$];

  // Outputs of every cycle, indexed by cycle
  bit     access_seen[$];
  bit     store_seen[$];

  // Latest acceptance of a load or store and of a store since the reset
  int     last_access_accept;
  int     last_store_accept;
  int     access_checked_to;
  int     store_checked_to;

  // Granted requests not yet answered, 1 for a write
  bit     outstanding[$];

  initial begin
    int setting;
    enable = 1;
    if ($value$plusargs("PENDING_CHECK=%d", setting)) enable = setting != 0;
    if (!enable) $display("tb: pending-output check off");
    clear();
  end

  function automatic void clear();
    live.delete();
    outstanding.delete();
    last_access_accept = -1;
    last_store_accept  = -1;
    access_checked_to  = -1;
    store_checked_to   = -1;
  endfunction

  function automatic void fault(string message);
    faults++;
    if (faults <= MESSAGES_MAX) $error("pending: cycle %0d: %s", cycle, message);
  endfunction

  // ===========================================================================
  // Decode
  // ===========================================================================

  // Vector loads and stores are LOAD-FP and STORE-FP with width 0, 5, 6 or 7,
  // whatever their other fields, so illegal forms count as well
  function automatic bit is_access(bit [31:0] instr);
    return (instr[6:0] == 7'b0000111 || instr[6:0] == 7'b0100111) &&
           (instr[14:12] == 3'b000 || instr[14:12] >= 3'b101);
  endfunction

  function automatic bit is_store(bit [31:0] instr);
    return is_access(instr) && instr[6:0] == 7'b0100111;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Every cycle of from..to had the output high
  function automatic void check_span(bit store, int from, int to, string what);
    for (int c = from; c <= to; c++) begin
      if (store ? !store_seen[c] : !access_seen[c]) begin
        fault($sformatf("%s low in cycle %0d while %s", store ? "o_vstore_pending" : "o_vaccess_pending",
                        c, what));
        return;
      end
    end
  endfunction

  // A request belongs to an access accepted before it, at the latest to the
  // youngest one, and that access is unfinished from the cycle after its
  // acceptance until this request is answered. Cycles already checked are
  // skipped, because they were high.
  function automatic void check_request(bit write);
    int from;

    from = last_access_accept + 1;
    if (access_checked_to + 1 > from) from = access_checked_to + 1;
    if (last_access_accept >= 0) begin
      check_span(0, from, cycle, $sformatf("a %s request is on the port (access accepted in cycle %0d)",
                                           write ? "write" : "read", last_access_accept));
      access_checked_to = cycle;
    end
    if (!write || last_store_accept < 0) return;
    from = last_store_accept + 1;
    if (store_checked_to + 1 > from) from = store_checked_to + 1;
    check_span(1, from, cycle, $sformatf("a write request is on the port (store accepted in cycle %0d)",
                                         last_store_accept));
    store_checked_to = cycle;
  endfunction

  // An illegal or faulting access counts until its trap is reported
  function automatic void check_trap(entry_t entry);
    string what = $sformatf("tag %0d accepted in cycle %0d waits for its trap report in cycle %0d",
                            entry.tag, entry.accept_cycle, cycle);
    checked_traps++;
    check_span(0, entry.accept_cycle + 1, cycle, what);
    if (entry.store) check_span(1, entry.accept_cycle + 1, cycle, what);
  endfunction

  // ===========================================================================
  // Removal
  // ===========================================================================

  function automatic void acknowledge();
    if (live.size() == 0 || live[0].tag != tb.report_tag) return;
    if (tb.report_trap === 1'b1) begin
      if (live[0].access) check_trap(live[0]);
      live.delete();
      return;
    end
    void'(live.pop_front());
  endfunction

  // A kill takes effect in the cycle after it is sent, and a kill that names
  // no live instruction is ignored by the block
  function automatic void kill();
    foreach (live[i]) begin
      if (live[i].tag == tb.resolve_tag) begin
        while (live.size() > i) void'(live.pop_back());
        return;
      end
    end
  endfunction

  // ===========================================================================
  // Cycle
  // ===========================================================================

  always @(posedge tb.clk) cycle++;

  always @(negedge tb.clk) begin
    while (access_seen.size() <= cycle) begin
      access_seen.push_back(0);
      store_seen.push_back(0);
    end
    access_seen[cycle] = tb.vaccess_pending === 1'b1;
    store_seen[cycle]  = tb.vstore_pending === 1'b1;

    if (tb.rst_n !== 1'b1) begin
      clear();
    end else if (enable) begin

      // The cycle after acceptance
      foreach (live[i]) begin
        if (live[i].access && live[i].accept_cycle == cycle - 1) begin
          checked_accesses++;
          if (tb.vaccess_pending !== 1'b1) begin
            fault($sformatf("o_vaccess_pending low in the cycle after tag %0d was accepted", live[i].tag));
          end
          if (live[i].store && tb.vstore_pending !== 1'b1) begin
            fault($sformatf("o_vstore_pending low in the cycle after tag %0d was accepted", live[i].tag));
          end
        end
      end

      // Requests on the port and answers outstanding
      if (tb.mem_req === 1'b1) check_request(tb.mem_we === 1'b1);
      foreach (outstanding[i]) begin
        if (tb.vaccess_pending !== 1'b1) fault("o_vaccess_pending low with a request unanswered");
        if (outstanding[i] && tb.vstore_pending !== 1'b1) fault("o_vstore_pending low with a write unanswered");
      end
      if (tb.mem_rvalid === 1'b1 && outstanding.size() != 0) void'(outstanding.pop_front());
      if (tb.mem_req === 1'b1 && tb.mem_gnt === 1'b1) outstanding.push_back(tb.mem_we === 1'b1);

      // Reports and kills of this cycle, then a stop done, which removes
      // every instruction left unacknowledged
      if (tb.report_valid === 1'b1) acknowledge();
      if (tb.resolve_valid === 1'b1 && tb.resolve_kill === 1'b1) kill();
      if (tb.stop_done === 1'b1) live.delete();

      // Acceptance
      if (tb.issue_valid === 1'b1 && tb.issue_ready === 1'b1) begin
        entry_t entry;
        entry.tag          = tb.issue_tag;
        entry.accept_cycle = cycle;
        entry.access       = is_access(tb.issue_instr);
        entry.store        = is_store(tb.issue_instr);
        live.push_back(entry);
        if (entry.access) last_access_accept = cycle;
        if (entry.store) last_store_accept = cycle;
      end
    end
  end

  final begin
    if (enable) begin
      $display("tb: pending watch checked %0d accesses and %0d trap reports, %0d faults", checked_accesses,
               checked_traps, faults);
      if (faults > MESSAGES_MAX) $error("pending: %0d faults in all", faults);
    end
  end

endmodule

bind chv_tb_top chv_tb_pending_watch u_pending_watch (.tb(tb_if));
