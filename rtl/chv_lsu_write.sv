// =============================================================================
// chv_lsu_write.sv : load-store memory port and register writer
// =============================================================================

module chv_lsu_write
  import chv_pkg::*;
  import chv_lsu_pkg::*;
#(
  localparam int unsigned STEP_DEPTH   = 8,
  localparam int unsigned STEP_COUNT_W = $clog2(STEP_DEPTH + 1),
  localparam int unsigned REQ_DEPTH    = MEM_RESP_DEPTH,
  localparam int unsigned REQ_COUNT_W  = $clog2(REQ_DEPTH + 1)
) (
  input logic i_clk,
  input logic i_rst_n,

  // Tokens in walk order
  input  logic                           i_token_valid,
  input  step_token_t                    i_token,
  input  logic        [            31:0] i_store_word,
  output logic        [STEP_COUNT_W-1:0] o_step_count,
  output logic        [ REQ_COUNT_W-1:0] o_req_count,
  output logic                           o_req_pop,

  // Closing token details
  input  cause_e                i_close_cause,
  input  logic   [    XLEN-1:0] i_close_tval,
  input  logic   [VSTART_W-1:0] i_close_vstart,
  input  logic                  i_close_wrote,
  output logic                  o_close_pop,

  // Sequencer state
  input logic [WIN_DEPTH-1:0][EG_LIMIT_W-1:0] i_wr_limit,
  input logic [WIN_DEPTH-1:0]                 i_may_write,
  input logic [WIN_DEPTH-1:0]                 i_may_read,
  input logic [WIN_DEPTH-1:0]                 i_flush_mask,
  input logic                                 i_halt,
  input logic [WIN_IDX_W-1:0]                 i_halt_entry,

  // Memory
  output logic              o_mem_req,
  input  logic              i_mem_gnt,
  output logic [ADDR_W-1:0] o_mem_addr,
  output logic              o_mem_we,
  output logic [       3:0] o_mem_be,
  output logic [      31:0] o_mem_wdata,
  input  logic              i_mem_rvalid,
  input  logic [      31:0] i_mem_rdata,
  input  logic              i_mem_err,

  // Register file
  output vrf_wr_req_t o_wr_req,
  input  logic        i_wr_gnt,

  // Events and status
  output logic                   o_done,
  output logic   [WIN_IDX_W-1:0] o_done_entry,
  output logic                   o_trap,
  output logic   [WIN_IDX_W-1:0] o_trap_entry,
  output cause_e                 o_trap_cause,
  output logic   [     XLEN-1:0] o_trap_tval,
  output logic   [ VSTART_W-1:0] o_trap_vstart,
  output logic                   o_halted,
  output logic   [WIN_IDX_W-1:0] o_halted_entry,
  output logic                   o_halted_wrote,
  output logic   [ VSTART_W-1:0] o_halted_vstart,
  output logic                   o_bus_err,
  output logic   [   ADDR_W-1:0] o_bus_err_addr,
  output logic                   o_busy
);

  localparam int unsigned PLACE_COUNT_W = $clog2(MEM_RESP_DEPTH + 1);

  typedef struct packed {
    logic [WIN_IDX_W-1:0]  entry;
    logic [LSU_WORD_W-1:0] word_addr;
    logic                  we;
    logic [3:0]            be;
    logic [31:0]           wdata;
  } mem_req_t;

  // Response place, reserved at the grant and filled by the response
  typedef struct packed {
    logic [WIN_IDX_W-1:0] entry;
    logic                 dead;
    logic                 err;
    logic [31:0]          rdata;
  } resp_place_t;

  typedef mem_req_t [REQ_DEPTH-1:0] req_slots_t;
  typedef step_token_t [STEP_DEPTH-1:0] step_slots_t;

  // ===========================================================================
  // Request queue and memory port
  // ===========================================================================

  // Work of a removed entry is a tail of each queue, because accesses walk in
  // program order and a flush removes an entry with every younger one. The
  // queues cut that tail in the flush cycle, so no entry number is ever
  // matched after it has been freed.
  mem_req_t                     req_push_data;
  mem_req_t                     req_head;
  mem_req_t                     req_next;
  mem_req_t [    REQ_DEPTH-1:0] req_slots;
  logic     [    REQ_DEPTH-1:0] req_cut;
  logic                         req_push;
  logic                         req_pop;
  logic     [  REQ_COUNT_W-1:0] req_count;
  logic     [PLACE_COUNT_W-1:0] reserved_r;
  logic     [PLACE_COUNT_W-1:0] filled_r;
  logic     [PLACE_COUNT_W-1:0] outstanding;
  logic                         head_may_send;
  logic                         presented_r;
  logic                         head_dead_r;

  logic [REQ_DEPTH-1:0][$bits(mem_req_t)-1:0] req_slot_bits;

  assign req_push = i_token_valid && i_token.requested && !i_flush_mask[i_token.entry];
  assign req_push_data.entry = i_token.entry;
  assign req_push_data.word_addr = i_token.word_addr;
  assign req_push_data.we = i_token.store;
  assign req_push_data.be = i_token.be;
  assign req_push_data.wdata = i_store_word;

  // A presented request stays until granted, even if its load is removed
  // meanwhile, because the port may not withdraw it. Its response is then
  // dropped.
  always_comb begin
    for (int unsigned slot = 0; slot < REQ_DEPTH; slot++) begin
      req_cut[slot] = i_flush_mask[req_slots[slot].entry];
    end
    req_cut[0] = req_cut[0] && !o_mem_req;
  end

  chv_lsu_queue #(
    .WIDTH($bits(mem_req_t)),
    .DEPTH(REQ_DEPTH)
  ) u_req_queue (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (1'b0),
    .i_cut      (req_cut),
    .i_push     (req_push),
    .i_push_data(req_push_data),
    .i_pop      (req_pop),
    .o_head     (req_head),
    .o_next     (req_next),
    .o_slots    (req_slot_bits),
    .o_count    (req_count)
  );

  assign req_slots = req_slots_t'(req_slot_bits);

  // Stores wait for the write permission. A load reads once it is resolved,
  // and its responses wait in their places until it may write. No request
  // starts in the cycle that removes its load. Every granted request has a
  // place reserved, so responses are never refused.
  always_comb begin
    outstanding   = reserved_r - filled_r;
    head_may_send = i_may_write[req_head.entry] || (!req_head.we && i_may_read[req_head.entry]);
  end

  assign o_mem_req   = (req_count != '0)
                       && (presented_r
                           || (head_may_send && !i_flush_mask[req_head.entry]
                               && (32'(outstanding) < MEM_OUTSTANDING)
                               && (32'(reserved_r) < MEM_RESP_DEPTH)));
  assign o_mem_addr = {req_head.word_addr, 2'b00};
  assign o_mem_we = req_head.we;
  assign o_mem_be = req_head.be;
  assign o_mem_wdata = req_head.wdata;
  assign req_pop = o_mem_req && i_mem_gnt;

  assign o_req_count = req_count;
  assign o_req_pop   = req_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      presented_r <= 1'b0;
      head_dead_r <= 1'b0;
    end else begin
      presented_r <= o_mem_req && !i_mem_gnt;
      head_dead_r <= o_mem_req && !i_mem_gnt && (head_dead_r || i_flush_mask[req_head.entry]);
    end
  end

  // ===========================================================================
  // Response places
  // ===========================================================================

  // Responses of a removed load keep their places, marked dead, until they
  // arrive, and then leave without a write or a bus error
  resp_place_t [MEM_RESP_DEPTH-1:0] place_r;
  resp_place_t [MEM_RESP_DEPTH-1:0] place_nxt;
  logic                             resp_err;
  logic        [              31:0] resp_data;
  logic                             resp_ready;
  logic                             resp_pop;
  logic                             resp_drop;
  logic                             resp_leave;
  logic        [ PLACE_COUNT_W-1:0] fill_at;
  logic        [ PLACE_COUNT_W-1:0] reserve_at;

  always_comb begin
    resp_err   = place_r[0].err;
    resp_data  = place_r[0].rdata;
    resp_ready = (filled_r != '0) && !place_r[0].dead;
    resp_drop  = (filled_r != '0) && place_r[0].dead;
    resp_leave = resp_pop || resp_drop;
    fill_at    = filled_r - PLACE_COUNT_W'(resp_leave);
    reserve_at = reserved_r - PLACE_COUNT_W'(resp_leave);

    place_nxt = place_r;
    for (int unsigned place = 0; place < MEM_RESP_DEPTH; place++) begin
      if (i_flush_mask[place_r[place].entry]) begin
        place_nxt[place].dead = 1'b1;
      end
    end
    if (resp_leave) begin
      place_nxt = place_nxt >> $bits(resp_place_t);
    end
    for (int unsigned place = 0; place < MEM_RESP_DEPTH; place++) begin
      if (i_mem_rvalid && (32'(fill_at) == place)) begin
        place_nxt[place].err   = i_mem_err;
        place_nxt[place].rdata = i_mem_rdata;
      end
      if (req_pop && (32'(reserve_at) == place)) begin
        place_nxt[place].entry = req_head.entry;
        place_nxt[place].dead  = head_dead_r || i_flush_mask[req_head.entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
      filled_r   <= '0;
      place_r    <= '0;
    end else begin
      reserved_r <= reserve_at + PLACE_COUNT_W'(req_pop);
      filled_r   <= fill_at + PLACE_COUNT_W'(i_mem_rvalid);
      place_r    <= place_nxt;
    end
  end

  // ===========================================================================
  // Step queue
  // ===========================================================================

  step_token_t                  token;
  // Only the head token is looked at
  /* verilator lint_off UNUSEDSIGNAL */
  step_token_t                  token_next;
  mem_req_t                     req_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  step_token_t [STEP_DEPTH-1:0] step_slots;
  logic        [STEP_DEPTH-1:0] step_cut;
  logic                         step_push;
  logic                         step_pop;
  logic                         step_empty;
  logic                         close_pop;

  logic [STEP_DEPTH-1:0][$bits(step_token_t)-1:0] step_slot_bits;

  assign step_push  = i_token_valid && !i_flush_mask[i_token.entry];
  assign req_unused = req_next;

  always_comb begin
    for (int unsigned slot = 0; slot < STEP_DEPTH; slot++) begin
      step_cut[slot] = i_flush_mask[step_slots[slot].entry];
    end
  end

  chv_lsu_queue #(
    .WIDTH($bits(step_token_t)),
    .DEPTH(STEP_DEPTH)
  ) u_step_queue (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_clear    (1'b0),
    .i_cut      (step_cut),
    .i_push     (step_push),
    .i_push_data(i_token),
    .i_pop      (step_pop),
    .o_head     (token),
    .o_next     (token_next),
    .o_slots    (step_slot_bits),
    .o_count    (o_step_count)
  );

  assign step_slots = step_slots_t'(step_slot_bits);

  assign step_empty = (o_step_count == '0);

  // ===========================================================================
  // Register writer
  // ===========================================================================

  logic                 wr_valid_r;
  logic                 wr_req_r;
  logic [WIN_IDX_W-1:0] wr_entry_r;
  logic [EG_ADDR_W-1:0] wr_addr_r;
  logic [     EG_W-1:0] wr_data_r;
  logic [     EG_W-1:0] wr_bit_en_r;
  logic                 wr_last_r;
  logic [ VSTART_W-1:0] wr_elem_r;

  logic [31:0] window_data_r;
  logic [ 3:0] window_en_r;

  // Element loads gather the elements of one EG before its single write
  logic                 asm_valid_r;
  logic [WIN_IDX_W-1:0] asm_entry_r;
  logic [EG_ADDR_W-1:0] asm_eg_r;
  logic [     EG_W-1:0] asm_data_r;
  logic [          3:0] asm_en_r;
  logic [ VSTART_W-1:0] asm_elem_r;

  // Halt of a load: words whose write request is not out are dropped, and the
  // first element of the first dropped EG is the restart point
  logic                dropped_r;
  logic [VSTART_W-1:0] restart_r;
  logic                halt_claims;
  logic                skip;
  logic                drop_wr;
  logic                drop_asm;
  logic                dropped;
  logic [VSTART_W-1:0] restart;

  logic        wr_leaving;
  logic        wr_free;
  logic        resp_ok;
  logic        load_ok;
  logic        closing;
  logic        makes_write;
  logic        elem_load;
  logic        asm_same;
  logic        asm_spill;
  logic [31:0] cur_data;
  logic [ 3:0] cur_en;
  logic [ 2:0] shift;
  logic [63:0] pair_data;
  logic [ 7:0] pair_en;
  logic [31:0] eg_data;
  logic [ 3:0] eg_en;
  logic [31:0] elem_data;
  logic [ 3:0] elem_en;
  logic [ 3:0] elem_mask;
  logic        token_allowed;
  logic        asm_allowed;
  logic        held_allowed;
  logic        wr_req_nxt;

  always_comb begin
    o_wr_req        = '0;
    o_wr_req.valid  = wr_req_r;
    o_wr_req.entry  = wr_entry_r;
    o_wr_req.addr   = wr_addr_r;
    o_wr_req.data   = wr_data_r;
    o_wr_req.bit_en = wr_bit_en_r;
  end

  always_comb begin
    wr_leaving = wr_req_r && i_wr_gnt;
    wr_free    = !wr_valid_r || wr_leaving;
    resp_ok    = !token.requested || resp_ready;
    closing    = (token.kind != TOKEN_WORD);

    // Load words read ahead wait here, unrealigned, for the write permission
    load_ok = resp_ok && i_may_write[token.entry];
    makes_write = (token.kind == TOKEN_WORD) && !token.store && !token.elem
                  && !(token.first && (token.rot != 2'd0));
    elem_load = (token.kind == TOKEN_WORD) && !token.store && token.elem;
    asm_same = asm_valid_r && (asm_eg_r == token.eg_addr);

    // A load halted as the restart candidate does not wait for its write
    // limit, which an older committed instruction may hold closed
    halt_claims = i_halt && (i_halt_entry == token.entry);
    skip        = halt_claims && (token.kind == TOKEN_WORD) && !token.store;
    drop_wr     = wr_valid_r && !wr_req_r && i_halt && (i_halt_entry == wr_entry_r);
    drop_asm    = asm_valid_r && i_halt && (i_halt_entry == asm_entry_r);

    step_pop = 1'b0;
    if (!step_empty) begin
      if (skip) begin
        step_pop = resp_ok && (!token.last || (!wr_valid_r && !asm_valid_r));
      end else if (closing) begin
        step_pop = !wr_valid_r && !asm_valid_r;
      end else if (token.store) begin
        step_pop = resp_ok && (!token.last || !wr_valid_r);
      end else if (elem_load) begin
        step_pop = load_ok && (!asm_valid_r || asm_same || wr_free);
      end else begin
        step_pop = load_ok && (!makes_write || wr_free);
      end
    end
    resp_pop = step_pop && token.requested;
    close_pop = step_pop && closing && (token.kind != TOKEN_END);
    asm_spill = asm_valid_r && wr_free && !step_empty && !drop_asm
                && ((step_pop && elem_load && !skip && !asm_same) || closing);

    // The held write is older than the assembled EG, which is older than
    // every queued token
    dropped = dropped_r || drop_wr || drop_asm || (step_pop && skip);
    if (dropped_r) begin
      restart = restart_r;
    end else if (drop_wr) begin
      restart = wr_elem_r;
    end else if (drop_asm) begin
      restart = asm_elem_r;
    end else begin
      restart = token.first_elem;
    end

    // Error responses leave the load bytes of the word unwritten
    cur_data = resp_data;
    cur_en   = (token.requested && !resp_err) ? token.be : 4'b0000;

    // Realign: EG bytes start at byte rot of the older word, or at the newer word when aligned
    shift     = (token.rot == 2'd0) ? 3'd4 : {1'b0, token.rot};
    pair_data = {cur_data, window_data_r};
    pair_en   = {cur_en, window_en_r};
    eg_data   = 32'(pair_data >> (8 * int'(shift)));
    eg_en     = 4'(pair_en >> shift);

    // Element: from its memory lane to its lane in the EG
    elem_mask = 4'((5'd1 << (5'd1 << token.eew)) - 5'd1);
    elem_data = (cur_data >> (8 * int'(token.mem_lane))) << (8 * int'(token.eg_lane));
    elem_en   = (token.requested && !resp_err) ? (elem_mask << token.eg_lane) : 4'b0000;
  end

  // Write request for the next cycle
  // The request leaves a flip-flop, so it is checked against this cycle's
  // limits. They only grow for a live entry, which makes the check safe.
  always_comb begin
    token_allowed = i_may_write[token.entry] && !i_flush_mask[token.entry]
                    && ({1'b0, token.eg_addr} < i_wr_limit[token.entry]);
    asm_allowed   = i_may_write[asm_entry_r] && !i_flush_mask[asm_entry_r]
                    && ({1'b0, asm_eg_r} < i_wr_limit[asm_entry_r]);
    held_allowed  = !i_flush_mask[wr_entry_r]
                    && (wr_req_r || (i_may_write[wr_entry_r]
                                     && ({1'b0, wr_addr_r} < i_wr_limit[wr_entry_r])));

    if (step_pop && makes_write && !skip) begin
      wr_req_nxt = token_allowed;
    end else if (asm_spill) begin
      wr_req_nxt = asm_allowed;
    end else begin
      wr_req_nxt = wr_valid_r && !wr_leaving && !drop_wr && held_allowed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r  <= 1'b0;
      wr_req_r    <= 1'b0;
      asm_valid_r <= 1'b0;
    end else begin
      wr_req_r <= wr_req_nxt;
      if ((step_pop && makes_write && !skip) || asm_spill) begin
        wr_valid_r <= 1'b1;
      end else if (wr_leaving || drop_wr) begin
        wr_valid_r <= 1'b0;
      end
      if (step_pop && elem_load && !skip) begin
        asm_valid_r <= 1'b1;
      end else if (asm_spill || drop_asm) begin
        asm_valid_r <= 1'b0;
      end
      if (!i_halt) begin
        dropped_r <= 1'b0;
      end else if (dropped) begin
        dropped_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (dropped && !dropped_r) begin
      restart_r <= restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_pop && makes_write && !skip) begin
      wr_entry_r <= token.entry;
      wr_addr_r  <= token.eg_addr;
      wr_data_r  <= eg_data;
      for (int unsigned lane = 0; lane < EG_BYTES; lane++) begin
        wr_bit_en_r[8*lane+:8] <= {8{eg_en[lane]}};
      end
      wr_last_r <= token.last;
      wr_elem_r <= token.first_elem;
    end else if (asm_spill) begin
      wr_entry_r <= asm_entry_r;
      wr_addr_r  <= asm_eg_r;
      wr_data_r  <= asm_data_r;
      for (int unsigned lane = 0; lane < EG_BYTES; lane++) begin
        wr_bit_en_r[8*lane+:8] <= {8{asm_en_r[lane]}};
      end
      wr_last_r <= 1'b0;
      wr_elem_r <= asm_elem_r;
    end
    if (step_pop && (token.kind == TOKEN_WORD) && !token.store) begin
      window_data_r <= cur_data;
      window_en_r   <= cur_en;
    end
    if (step_pop && elem_load && !skip) begin
      asm_entry_r <= token.entry;
      asm_eg_r    <= token.eg_addr;
      if (!asm_same) begin
        asm_elem_r <= token.first_elem;
      end
      for (int unsigned lane = 0; lane < EG_BYTES; lane++) begin
        if (elem_en[lane]) begin
          asm_data_r[8*lane+:8] <= elem_data[8*lane+:8];
        end else if (!asm_same) begin
          asm_data_r[8*lane+:8] <= '0;
        end
      end
      asm_en_r <= asm_same ? (asm_en_r | elem_en) : elem_en;
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  logic halt_at_end;
  logic halt_at_last;
  logic halt_at_drop;

  // A halted load whose words were dropped reports the halt where it would
  // have reported done: at its end token, its last word, or its last held write
  always_comb begin
    halt_at_end  = step_pop && (token.kind == TOKEN_END) && halt_claims && dropped;
    halt_at_last = step_pop && skip && token.last;
    halt_at_drop = drop_wr && wr_last_r;

    o_done       = 1'b0;
    o_done_entry = wr_entry_r;
    if (wr_leaving && wr_last_r) begin
      o_done = 1'b1;
    end else if (step_pop && ((token.kind == TOKEN_END) || (token.store && token.last))
                 && !halt_at_end) begin
      o_done       = 1'b1;
      o_done_entry = token.entry;
    end
  end

  // A trap reached while its entry is being halted is reported as the halt
  assign o_trap        = close_pop && (token.kind == TOKEN_TRAP) && !halt_claims;
  assign o_trap_entry  = token.entry;
  assign o_trap_cause  = i_close_cause;
  assign o_trap_tval   = i_close_tval;
  assign o_trap_vstart = i_close_vstart;

  assign o_halted        = (close_pop && ((token.kind == TOKEN_HALT) || halt_claims))
                           || halt_at_end || halt_at_last || halt_at_drop;
  assign o_halted_entry = halt_at_drop ? wr_entry_r : token.entry;
  assign o_halted_wrote = dropped || i_close_wrote;
  assign o_halted_vstart = dropped ? restart : i_close_vstart;

  assign o_bus_err      = resp_pop && resp_err;
  assign o_bus_err_addr = {token.word_addr, 2'b00};

  assign o_close_pop = close_pop;
  assign o_busy      = !step_empty || (req_count != '0) || (reserved_r != '0) || wr_valid_r
                       || asm_valid_r;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Assertions are not design logic
  // verilator coverage_off
`ifndef SYNTHESIS
  chv_lsu_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_req && !i_mem_gnt) |=>
      o_mem_req && $stable(
      o_mem_addr
  ) && $stable(
      o_mem_we
  ) && $stable(
      o_mem_be
  ) && $stable(
      o_mem_wdata
  ));

  chv_lsu_outstanding_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(outstanding) <= MEM_OUTSTANDING);

  chv_lsu_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mem_rvalid |-> (outstanding != '0));

  chv_lsu_places_ordered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) filled_r <= reserved_r);

  chv_lsu_req_allowed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_mem_req && !presented_r) |->
      i_may_write[req_head.entry] || (!o_mem_we && i_may_read[req_head.entry]));

  chv_lsu_store_in_flight_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((req_count != '0) && req_head.we) |-> !i_flush_mask[req_head.entry]);

  // A closing access has nothing left on the port, although the next one
  // may already read ahead
  logic close_clean;

  always_comb begin
    close_clean = 1'b1;
    for (int unsigned slot = 0; slot < REQ_DEPTH; slot++) begin
      if ((32'(req_count) > slot) && (req_slots[slot].entry == token.entry)) begin
        close_clean = 1'b0;
      end
    end
    for (int unsigned place = 0; place < MEM_RESP_DEPTH; place++) begin
      if ((32'(reserved_r) > place) && !place_r[place].dead
          && (place_r[place].entry == token.entry)) begin
        close_clean = 1'b0;
      end
    end
  end

  chv_lsu_close_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) close_pop |-> close_clean);

  chv_lsu_load_pop_may_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_pop && !closing && !token.store && !skip) |-> i_may_write[token.entry]);

  chv_lsu_writer_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid_r |-> !i_flush_mask[wr_entry_r]);

  chv_lsu_asm_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    asm_valid_r |-> !i_flush_mask[asm_entry_r]);

  chv_lsu_halt_may_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_halt && !step_empty && (token.entry == i_halt_entry)) |-> i_may_write[i_halt_entry]);

  chv_lsu_write_may_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_wr_req.valid |-> i_may_write[o_wr_req.entry]);

  chv_lsu_write_req_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wr_req_r |-> wr_valid_r);

  chv_lsu_write_req_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wr_req.valid && !i_wr_gnt && !i_flush_mask[o_wr_req.entry]) |=>
      o_wr_req.valid && $stable(
      o_wr_req
  ));

  chv_lsu_token_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_token_valid |-> (32'(o_step_count) < STEP_DEPTH));

  chv_lsu_close_written :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    close_pop |-> !wr_valid_r && !asm_valid_r);

  chv_lsu_asm_one_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (step_pop && elem_load && asm_valid_r) |-> (asm_entry_r == token.entry));

  // One write per EG and instruction
  logic [WIN_DEPTH-1:0][NUM_EGS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (wr_leaving) begin
        written_r[wr_entry_r][wr_addr_r] <= 1'b1;
      end
      for (int unsigned entry = 0; entry < WIN_DEPTH; entry++) begin
        if (i_flush_mask[entry] || (o_done && (32'(o_done_entry) == entry))
            || (o_halted && (32'(o_halted_entry) == entry))
            || (close_pop && (32'(token.entry) == entry))) begin
          written_r[entry] <= '0;
        end
      end
    end
  end

  chv_lsu_one_write_per_eg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_leaving |-> !written_r[wr_entry_r][wr_addr_r]);
`endif
  // verilator coverage_on

endmodule
