// =============================================================================
// chv_rand_prog.svh : constrained-random vector test program
// =============================================================================

class chv_rand_prog;

  // ===========================================================================
  // Operation table
  // ===========================================================================

  typedef enum int {
    KIND_SINGLE,
    KIND_CARRY,
    KIND_CARRY_OUT,
    KIND_MASK_OUT,
    KIND_WIDE,
    KIND_WIDE_W,
    KIND_NARROW,
    KIND_EXTEND,
    KIND_MASK_LOGIC,
    KIND_REDUCE,
    KIND_REDUCE_WIDE,
    KIND_UNARY
  } kind_e;

  typedef enum int {
    CLASS_INT,
    CLASS_MUL,
    CLASS_FP
  } class_e;

  localparam int unsigned FORM_VV = 1;
  localparam int unsigned FORM_VX = 2;
  localparam int unsigned FORM_VI = 4;

  localparam bit [2:0] F3_OPIVV = 3'd0;
  localparam bit [2:0] F3_OPFVV = 3'd1;
  localparam bit [2:0] F3_OPMVV = 3'd2;
  localparam bit [2:0] F3_OPFVF = 3'd5;
  localparam bit [2:0] F3_OPIVI = 3'd3;
  localparam bit [2:0] F3_OPIVX = 3'd4;
  localparam bit [2:0] F3_OPMVX = 3'd6;
  localparam bit [2:0] F3_CFG   = 3'd7;

  typedef struct {
    bit [5:0]    funct6;
    bit          opm;
    int unsigned forms;
    kind_e       kind;
    bit          fp;
    bit [4:0]    code;
  } op_t;

  protected op_t ops[$];
  protected op_t mul_ops[$];
  protected op_t fp_ops[$];

  // Same-width conversions of VFUNARY0
  localparam bit [4:0] FP_CONVERTS[6] = '{5'b00000, 5'b00001, 5'b00010, 5'b00011, 5'b00110, 5'b00111};

  // Decides which instructions the release executes
  chv_ref_model release_model;

  // ===========================================================================
  // Knobs
  // ===========================================================================

  rand int unsigned length;
  rand int unsigned weight_config;
  rand int unsigned weight_scalar;
  rand int unsigned weight_memory;
  rand int unsigned weight_csr;
  rand int unsigned mask_percent;
  rand int unsigned vstart_percent;
  rand int unsigned near_percent;

  // Set by plusargs, never randomized
  int unsigned illegal_percent;
  bit          arith_vstart;
  bit          spike;
  int unsigned mul_percent;
  int unsigned fp_percent;
  int unsigned perm_percent;
  int unsigned modes_percent;
  int unsigned sparse_percent;
  int unsigned fault_percent;
  int unsigned trim_percent;
  int unsigned bus_err_percent;
  int unsigned vector_target;

  constraint c_length {
    length inside {[150 : 400]};
  }

  constraint c_mix {
    weight_config  inside {[4 : 12]};
    weight_scalar  inside {[4 : 12]};
    weight_memory  inside {[8 : 24]};
    weight_csr     inside {[2 : 6]};
    mask_percent   inside {[0 : 50]};
    vstart_percent inside {[0 : 15]};
    near_percent   inside {[40 : 90]};
  }

  // ===========================================================================
  // Generation state
  // ===========================================================================

  protected chv_mem_image mem;
  protected int unsigned  pc;
  protected int unsigned  sew;
  protected int           lmul_log2;
  protected int unsigned  vl;
  protected bit           vtype_valid;
  protected bit           force_sew16;
  int unsigned            instructions;
  int unsigned            vectors;

  // Testbench hint TB_FAULT(kind, selector) in front of a load or store
  localparam int unsigned HINT_FAULT        = 'h300;
  localparam int unsigned FAULT_DENY_ALL    = 0;
  localparam int unsigned FAULT_DENY_INSIDE = 1;
  localparam int unsigned FAULT_MISALIGN    = 2;
  localparam int unsigned FAULT_TRIM        = 3;
  localparam int unsigned FAULT_BUS_ERROR   = 4;
  localparam int unsigned LONG_PROGRAM      = 1000;

  // The reference simulator rejects arithmetic at a nonzero vstart, which RVV
  // permits, so +GEN_SPIKE keeps nonzero vstart to loads and stores.
  function new();
    chv_mem_image scratch = new();

    illegal_percent = 0;
    spike           = $test$plusargs("GEN_SPIKE");
    arith_vstart    = !spike;

    // Multiply and divide are compared against the reference simulator only
    // in +GEN_SPIKE programs, which therefore draw them twice as often
    mul_percent     = spike ? 30 : 15;
    fp_percent      = 15;
    perm_percent    = 10;
    modes_percent   = 30;
    void'($value$plusargs("GEN_ILLEGAL=%d", illegal_percent));
    void'($value$plusargs("GEN_MUL=%d", mul_percent));
    void'($value$plusargs("GEN_FP=%d", fp_percent));
    void'($value$plusargs("GEN_PERM=%d", perm_percent));
    void'($value$plusargs("GEN_MODES=%d", modes_percent));

    // Sparse masks draw nothing when off, so other runs keep their programs
    sparse_percent  = 0;
    void'($value$plusargs("GEN_SPARSE=%d", sparse_percent));

    // Faults and stops get long programs, counted in vector instructions
    fault_percent   = 0;
    trim_percent    = 0;
    bus_err_percent = 0;
    vector_target   = 0;
    void'($value$plusargs("GEN_FAULTS=%d", fault_percent));
    void'($value$plusargs("GEN_TRIMS=%d", trim_percent));
    void'($value$plusargs("GEN_BUS_ERR=%d", bus_err_percent));
    if (fault_percent + trim_percent + bus_err_percent > 0 || stops_on()) vector_target = LONG_PROGRAM;
    void'($value$plusargs("GEN_VECTORS=%d", vector_target));

    // The reference simulator runs without the F extension
    if (spike) fp_percent = 0;
    release_model = new(scratch, 8'h00);

    // Integer
    add_op(6'b000000, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vadd
    add_op(6'b000010, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE);               // vsub
    add_op(6'b000011, 1'b0, FORM_VX | FORM_VI, KIND_SINGLE);               // vrsub
    add_op(6'b000100, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE);               // vminu
    add_op(6'b000101, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE);               // vmin
    add_op(6'b000110, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE);               // vmaxu
    add_op(6'b000111, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE);               // vmax
    add_op(6'b001001, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vand
    add_op(6'b001010, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vor
    add_op(6'b001011, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vxor
    add_op(6'b100101, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vsll
    add_op(6'b101000, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vsrl
    add_op(6'b101001, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vsra
    add_op(6'b101100, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_NARROW);     // vnsrl
    add_op(6'b101101, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_NARROW);     // vnsra

    // Carry
    add_op(6'b010000, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_CARRY);      // vadc
    add_op(6'b010010, 1'b0, FORM_VV | FORM_VX, KIND_CARRY);                // vsbc
    add_op(6'b010001, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_CARRY_OUT);  // vmadc
    add_op(6'b010011, 1'b0, FORM_VV | FORM_VX, KIND_CARRY_OUT);            // vmsbc

    // Compare
    add_op(6'b011000, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_MASK_OUT);   // vmseq
    add_op(6'b011001, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_MASK_OUT);   // vmsne
    add_op(6'b011010, 1'b0, FORM_VV | FORM_VX, KIND_MASK_OUT);             // vmsltu
    add_op(6'b011011, 1'b0, FORM_VV | FORM_VX, KIND_MASK_OUT);             // vmslt
    add_op(6'b011100, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_MASK_OUT);   // vmsleu
    add_op(6'b011101, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_MASK_OUT);   // vmsle
    add_op(6'b011110, 1'b0, FORM_VX | FORM_VI, KIND_MASK_OUT);             // vmsgtu
    add_op(6'b011111, 1'b0, FORM_VX | FORM_VI, KIND_MASK_OUT);             // vmsgt

    // Fixed point
    add_op(6'b100000, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vsaddu
    add_op(6'b100001, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vsadd
    add_op(6'b100010, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE);               // vssubu
    add_op(6'b100011, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE);               // vssub
    add_op(6'b101010, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vssrl
    add_op(6'b101011, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_SINGLE);     // vssra
    add_op(6'b101110, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_NARROW);     // vnclipu
    add_op(6'b101111, 1'b0, FORM_VV | FORM_VX | FORM_VI, KIND_NARROW);     // vnclip
    add_op(6'b001000, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE);               // vaaddu
    add_op(6'b001001, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE);               // vaadd
    add_op(6'b001010, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE);               // vasubu
    add_op(6'b001011, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE);               // vasub

    // Widening
    add_op(6'b110000, 1'b1, FORM_VV | FORM_VX, KIND_WIDE);                 // vwaddu
    add_op(6'b110001, 1'b1, FORM_VV | FORM_VX, KIND_WIDE);                 // vwadd
    add_op(6'b110010, 1'b1, FORM_VV | FORM_VX, KIND_WIDE);                 // vwsubu
    add_op(6'b110011, 1'b1, FORM_VV | FORM_VX, KIND_WIDE);                 // vwsub
    add_op(6'b110100, 1'b1, FORM_VV | FORM_VX, KIND_WIDE_W);               // vwaddu.w
    add_op(6'b110101, 1'b1, FORM_VV | FORM_VX, KIND_WIDE_W);               // vwadd.w
    add_op(6'b110110, 1'b1, FORM_VV | FORM_VX, KIND_WIDE_W);               // vwsubu.w
    add_op(6'b110111, 1'b1, FORM_VV | FORM_VX, KIND_WIDE_W);               // vwsub.w
    add_op(6'b010010, 1'b1, FORM_VV, KIND_EXTEND);                         // vzext, vsext

    // Mask logic
    for (int unsigned f = 24; f <= 31; f++) begin
      add_op(6'(f), 1'b1, FORM_VV, KIND_MASK_LOGIC);
    end

    // Reductions
    for (int unsigned f = 0; f <= 7; f++) begin
      add_op(6'(f), 1'b1, FORM_VV, KIND_REDUCE);
    end
    add_op(6'b110000, 1'b0, FORM_VV, KIND_REDUCE_WIDE);                    // vwredsumu
    add_op(6'b110001, 1'b0, FORM_VV, KIND_REDUCE_WIDE);                    // vwredsum

    // Multiply and divide
    add_op(6'b100101, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vmul
    add_op(6'b100111, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vmulh
    add_op(6'b100100, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vmulhu
    add_op(6'b100110, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vmulhsu
    add_op(6'b101101, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vmacc
    add_op(6'b101111, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vnmsac
    add_op(6'b101001, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vmadd
    add_op(6'b101011, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vnmsub
    add_op(6'b100000, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vdivu
    add_op(6'b100001, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vdiv
    add_op(6'b100010, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vremu
    add_op(6'b100011, 1'b1, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vrem
    add_op(6'b100111, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_MUL);    // vsmul
    add_op(6'b111000, 1'b1, FORM_VV | FORM_VX, KIND_WIDE, CLASS_MUL);      // vwmulu
    add_op(6'b111010, 1'b1, FORM_VV | FORM_VX, KIND_WIDE, CLASS_MUL);      // vwmulsu
    add_op(6'b111011, 1'b1, FORM_VV | FORM_VX, KIND_WIDE, CLASS_MUL);      // vwmul
    add_op(6'b111100, 1'b1, FORM_VV | FORM_VX, KIND_WIDE, CLASS_MUL);      // vwmaccu
    add_op(6'b111101, 1'b1, FORM_VV | FORM_VX, KIND_WIDE, CLASS_MUL);      // vwmacc
    add_op(6'b111110, 1'b1, FORM_VX, KIND_WIDE, CLASS_MUL);                // vwmaccus
    add_op(6'b111111, 1'b1, FORM_VV | FORM_VX, KIND_WIDE, CLASS_MUL);      // vwmaccsu

    // FP16, the scalar form being .vf
    add_op(6'b000000, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_FP);     // vfadd
    add_op(6'b000010, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_FP);     // vfsub
    add_op(6'b100111, 1'b0, FORM_VX, KIND_SINGLE, CLASS_FP);               // vfrsub
    add_op(6'b100100, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_FP);     // vfmul
    add_op(6'b000100, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_FP);     // vfmin
    add_op(6'b000110, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_FP);     // vfmax
    add_op(6'b001000, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_FP);     // vfsgnj
    add_op(6'b001001, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_FP);     // vfsgnjn
    add_op(6'b001010, 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_FP);     // vfsgnjx
    for (int unsigned f = 6'b101000; f <= 6'b101111; f++) begin
      add_op(6'(f), 1'b0, FORM_VV | FORM_VX, KIND_SINGLE, CLASS_FP);       // vfmadd to vfnmsac
    end
    add_op(6'b011000, 1'b0, FORM_VV | FORM_VX, KIND_MASK_OUT, CLASS_FP);   // vmfeq
    add_op(6'b011001, 1'b0, FORM_VV | FORM_VX, KIND_MASK_OUT, CLASS_FP);   // vmfle
    add_op(6'b011011, 1'b0, FORM_VV | FORM_VX, KIND_MASK_OUT, CLASS_FP);   // vmflt
    add_op(6'b011100, 1'b0, FORM_VV | FORM_VX, KIND_MASK_OUT, CLASS_FP);   // vmfne
    add_op(6'b011101, 1'b0, FORM_VX, KIND_MASK_OUT, CLASS_FP);             // vmfgt
    add_op(6'b011111, 1'b0, FORM_VX, KIND_MASK_OUT, CLASS_FP);             // vmfge
    add_op(6'b000001, 1'b0, FORM_VV, KIND_REDUCE, CLASS_FP);               // vfredusum
    add_op(6'b000011, 1'b0, FORM_VV, KIND_REDUCE, CLASS_FP);               // vfredosum
    add_op(6'b000101, 1'b0, FORM_VV, KIND_REDUCE, CLASS_FP);               // vfredmin
    add_op(6'b000111, 1'b0, FORM_VV, KIND_REDUCE, CLASS_FP);               // vfredmax
    add_op(6'b010011, 1'b0, FORM_VV, KIND_UNARY, CLASS_FP, 5'b10000);      // vfclass
    foreach (FP_CONVERTS[i]) begin
      add_op(6'b010010, 1'b0, FORM_VV, KIND_UNARY, CLASS_FP, FP_CONVERTS[i]);
    end
  endfunction

  static function bit stops_on();
    int unsigned percent = 0;
    int unsigned every   = 0;
    void'($value$plusargs("STOP_PCT=%d", percent));
    void'($value$plusargs("STOP_EVERY=%d", every));
    return percent > 0 || every > 0;
  endfunction

  protected function void add_op(bit [5:0] funct6, bit opm, int unsigned forms, kind_e kind,
                                 class_e op_class = CLASS_INT, bit [4:0] code = 5'd0);
    op_t op;
    op.funct6 = funct6;
    op.opm    = opm;
    op.forms  = forms;
    op.kind   = kind;
    op.fp     = op_class == CLASS_FP;
    op.code   = code;
    case (op_class)
      CLASS_MUL: mul_ops.push_back(op);
      CLASS_FP:  fp_ops.push_back(op);
      default:   ops.push_back(op);
    endcase
  endfunction

  // ===========================================================================
  // Program
  // ===========================================================================

  function void build(chv_mem_image image, int unsigned seed);
    process      thread = process::self();
    int unsigned limit;

    this.srandom(seed);
    if (this.randomize() == 0) begin
      $error("chv_rand_prog: knob randomization failed for seed %0d", seed);
    end

    // A shorter run of the same seed keeps the program up to the cut, which
    // lets a failure be narrowed down to one instruction
    if (vector_target > 0) length = GEN_CODE_LIMIT / 4;
    if ($value$plusargs("GEN_LENGTH=%d", limit) && limit < length) length = limit;
    thread.srandom(seed);

    mem          = image;
    pc           = GEN_CODE_BASE;
    instructions = 0;
    vectors      = 0;
    vtype_valid  = 1'b0;
    force_sew16  = 1'b0;

    fill_data();
    prologue();
    while (instructions < length && pc < GEN_CODE_LIMIT - 64 && (vector_target == 0 || vectors < vector_target)) begin
      body_step();
    end
    emit(32'h0000_0073);
  endfunction

  // Random bytes everywhere in the data area except the register init block
  protected function void fill_data();
    for (int unsigned addr = GEN_DATA_BASE; addr < GEN_DATA_LIMIT; addr += 4) begin
      if (addr < GEN_INIT_BASE || addr >= GEN_INIT_LIMIT) begin
        mem.write32(addr, $urandom());
      end
    end
  endfunction

  // The handler steps over a trapping instruction, so illegal ones only cost a
  // trap. It clears vstart, which a memory fault leaves at the faulting
  // element, so that the next instruction starts at element 0. mtvec is formed
  // with auipc to keep the code position independent.
  protected function void prologue();
    emit(enc_jal(0, 24));
    emit(enc_csr(3'b010, REG_TRAP, 12'h341, 0));
    emit(enc_addi(REG_TRAP, REG_TRAP, 4));
    emit(enc_csr(3'b001, 0, 12'h341, REG_TRAP));
    emit(enc_csr(3'b101, 0, 12'h008, 0));
    emit(32'h3020_0073);
    emit(enc_auipc(REG_TRAP, 0));
    emit(enc_addi(REG_TRAP, REG_TRAP, -20));
    emit(enc_csr(3'b001, 0, 12'h305, REG_TRAP));

    // Whole vector register file
    emit_li(REG_ADDR, GEN_INIT_BASE);
    for (int unsigned group = 0; group < 4; group++) begin
      emit(enc_load(3'd7, 1'b1, 5'b01000, REG_ADDR, 3'b110, 8 * group));
      if (group < 3) begin
        emit(enc_addi(REG_ADDR, REG_ADDR, 128));
      end
    end

    // Scalar operands
    for (int unsigned rd = 1; rd <= REG_LAST; rd++) begin
      emit_li(rd, random_scalar());
    end

    // f operands of .vf instructions, binary16 boxed by fmv.h.x
    if (fp_percent > 0 && fp_built()) begin
      for (int unsigned rd = 0; rd < 32; rd++) begin
        emit({7'b1111010, 5'd0, 5'($urandom_range(REG_LAST, 1)), 3'b000, 5'(rd), 7'h53});
      end
    end

    emit_config();
  endfunction

  protected function void body_step();
    int unsigned total;
    int unsigned pick;

    total = weight_config + weight_scalar + weight_memory + weight_csr + 50;
    pick  = $urandom_range(total - 1);

    if (pick < weight_config) begin
      emit_config();
      return;
    end
    pick -= weight_config;

    if (pick < weight_scalar) begin
      emit_scalar();
      return;
    end
    pick -= weight_scalar;

    if (pick < weight_memory) begin
      emit_memory();
      return;
    end
    pick -= weight_memory;

    if (pick < weight_csr) begin
      emit_csr_access();
    end else begin
      emit_arith();
    end
  endfunction

  // ===========================================================================
  // Configuration
  // ===========================================================================

  protected function void choose_vtype(output int unsigned new_sew, output int new_lmul_log2);
    int unsigned sew_log2 = force_sew16 ? 4 : $urandom_range(5, 3);
    new_sew       = 1 << sew_log2;
    new_lmul_log2 = int'($urandom_range(3 + 3, int'(sew_log2) - 5 + 3)) - 3;
  endfunction

  protected function int unsigned vlmax_of(int unsigned of_sew, int of_lmul_log2);
    int unsigned elements = 128 / of_sew;
    return (of_lmul_log2 >= 0) ? elements << of_lmul_log2 : elements >> -of_lmul_log2;
  endfunction

  protected function bit [10:0] vtype_bits(int unsigned of_sew, int of_lmul_log2);
    bit [2:0] vsew = (of_sew == 8) ? 3'd0 : (of_sew == 16) ? 3'd1 : 3'd2;
    bit [1:0] agnostic = 2'($urandom_range(3));
    return {3'b000, agnostic, vsew, 3'(of_lmul_log2)};
  endfunction

  protected function void emit_config();
    int unsigned new_sew;
    int          new_lmul_log2;
    int unsigned vlmax;
    int unsigned avl;
    int unsigned rd;
    int unsigned rs1;
    bit [10:0]   vtype;
    int unsigned form = $urandom_range(4);

    choose_vtype(new_sew, new_lmul_log2);
    vlmax = vlmax_of(new_sew, new_lmul_log2);
    vtype = vtype_bits(new_sew, new_lmul_log2);
    rd    = ($urandom_range(3) == 0) ? 0 : $urandom_range(REG_LAST, 1);
    rs1   = $urandom_range(REG_LAST, 1);
    avl   = ($urandom_range(3) == 0) ? $urandom_range(200) : $urandom_range(vlmax + 2);

    // Keeping vl needs an unchanged SEW/LMUL ratio
    if (form == 4 && !(vtype_valid && $clog2(new_sew) - new_lmul_log2 == $clog2(sew) - lmul_log2)) begin
      form = 0;
    end

    case (form)
      0: begin
        emit_li(rs1, avl);
        emit(enc_opv({1'b0, vtype[10:6]}, vtype[5], vtype[4:0], 5'(rs1), F3_CFG, 5'(rd)));
        vl = (avl < vlmax) ? avl : vlmax;
      end
      1: begin
        emit_li(rs1, avl);
        emit_li(REG_TEMP, 32'(vtype));
        emit({7'b1000000, 5'(REG_TEMP), 5'(rs1), F3_CFG, 5'(rd), 7'h57});
        vl = (avl < vlmax) ? avl : vlmax;
      end
      2: begin
        if (rd == 0) rd = rs1;
        emit(enc_opv({1'b0, vtype[10:6]}, vtype[5], vtype[4:0], 5'd0, F3_CFG, 5'(rd)));
        vl = vlmax;
      end
      3: begin
        avl = $urandom_range(31);
        emit(enc_opv({2'b11, vtype[9:6]}, vtype[5], vtype[4:0], 5'(avl), F3_CFG, 5'(rd)));
        vl = (avl < vlmax) ? avl : vlmax;
      end
      default: begin
        emit(enc_opv({1'b0, vtype[10:6]}, vtype[5], vtype[4:0], 5'd0, F3_CFG, 5'd0));
      end
    endcase

    sew         = new_sew;
    lmul_log2   = new_lmul_log2;
    vtype_valid = 1'b1;
  endfunction

  // ===========================================================================
  // Scalar and CSR instructions
  // ===========================================================================

  protected function bit [31:0] random_scalar();
    case ($urandom_range(5))
      0:       return $urandom_range(31);
      1:       return -$urandom_range(32);
      2:       return 32'h8000_0000 >> $urandom_range(31);
      3:       return {($urandom_range(1) != 0) ? 16'hffff : 16'h0000, 16'($urandom())};
      default: return $urandom();
    endcase
  endfunction

  protected function void emit_scalar();
    int unsigned rd = $urandom_range(REG_LAST, 1);
    if ($urandom_range(1) == 0) begin
      emit_li(rd, random_scalar());
    end else begin
      emit(enc_addi(rd, $urandom_range(REG_LAST, 0), int'($urandom_range(4095)) - 2048));
    end
  endfunction

  protected function void emit_csr_access();
    int unsigned rd = $urandom_range(REG_LAST, 0);

    // Rounding mode and flags, only where FP16 instructions can use them
    if (fp_percent > 0 && fp_built() && $urandom_range(2) == 0) begin
      case ($urandom_range(3))
        0, 1:    emit(enc_csr(3'b101, rd, 12'h002, $urandom_range(4)));
        2:       emit(enc_csr(3'b010, rd, 12'h001, 0));
        default: emit(enc_csr(3'b111, rd, 12'h003, $urandom_range(31)));
      endcase
      return;
    end
    case ($urandom_range(7))
      0, 1: emit(enc_csr(3'b101, rd, 12'h00A, $urandom_range(3)));
      2:    emit(enc_csr(3'b010, rd, 12'hC20, 0));
      3:    emit(enc_csr(3'b010, rd, 12'hC21, 0));
      4:    emit(enc_csr(3'b010, rd, 12'h009, 0));
      5:    emit(enc_csr(3'b101, rd, 12'h009, 0));
      6:    emit(enc_csr(3'b010, rd, 12'h00F, 0));
      default: begin
        emit_li(REG_TEMP, $urandom_range(7));
        emit(enc_csr(3'b001, rd, 12'h00F, REG_TEMP));
      end
    endcase
  endfunction

  // Nonzero vstart before the next vector instruction
  protected function void maybe_vstart(bit forbidden);
    int unsigned value;
    if (forbidden || $urandom_range(99) >= vstart_percent) return;
    value = ($urandom_range(3) == 0) ? $urandom_range(127, 1) : $urandom_range((vl > 1) ? vl : 1, 1);
    if (value < 32) begin
      emit(enc_csr(3'b101, 0, 12'h008, value));
    end else begin
      emit_li(REG_TEMP, value);
      emit(enc_csr(3'b001, 0, 12'h008, REG_TEMP));
    end
  endfunction

  // ===========================================================================
  // Register groups
  // ===========================================================================

  protected function int unsigned regs_of(int emul_log2);
    return (emul_log2 > 0) ? (1 << emul_log2) : 1;
  endfunction

  protected function int unsigned pick_group(int unsigned regs, bit avoid_v0);
    int unsigned first = avoid_v0 ? 1 : 0;
    return $urandom_range(32 / regs - 1, first) * regs;
  endfunction

  protected function bit overlaps(int unsigned a, int unsigned a_regs, int unsigned b, int unsigned b_regs);
    return (a < b + b_regs) && (b < a + a_regs);
  endfunction

  // A group that avoids another, or sits in its top part when top is set
  protected function int unsigned pick_apart(int unsigned regs, int unsigned other, int unsigned other_regs,
                                             bit avoid_v0, bit top);
    int unsigned reg_num;
    if (top && other_regs > regs) return other + other_regs - regs;
    for (int tries = 0; tries < 64; tries++) begin
      reg_num = pick_group(regs, avoid_v0);
      if (!overlaps(reg_num, regs, other, other_regs)) return reg_num;
    end
    return (other + other_regs) % 32;
  endfunction

  // ===========================================================================
  // Arithmetic
  // ===========================================================================

  // The release executes the instruction class of op
  protected function bit op_built(op_t op);
    bit [2:0] funct3;
    if (op.fp) funct3 = ((op.forms & FORM_VV) != 0) ? F3_OPFVV : F3_OPFVF;
    else if (op.opm) funct3 = ((op.forms & FORM_VV) != 0) ? F3_OPMVV : F3_OPMVX;
    else funct3 = ((op.forms & FORM_VV) != 0) ? F3_OPIVV : F3_OPIVX;
    return release_model.supported(enc_opv(op.funct6, 1'b1, 5'd8, (op.kind == KIND_UNARY) ? op.code : 5'd16,
                                     funct3, 5'd24));
  endfunction

  protected function bit fp_built();
    return release_model.supported(enc_opv(6'b000000, 1'b1, 5'd8, 5'd16, F3_OPFVV, 5'd24));
  endfunction

  protected function void emit_arith();
    op_t         op;
    int unsigned form;
    bit [2:0]    funct3;
    bit          vm;
    bit          illegal;
    int unsigned narrow_regs;
    int unsigned wide_regs;
    int unsigned vd, vs1, vs2;
    bit [4:0]    src1;
    int unsigned pick = $urandom_range(99);

    // Instruction class, falling back to the integer unit where the release
    // does not execute it
    if (pick < perm_percent) begin
      if (emit_permute()) return;
      op = ops[$urandom_range(ops.size() - 1)];
    end else if (pick < perm_percent + mul_percent) begin
      op = mul_ops[$urandom_range(mul_ops.size() - 1)];
    end else if (pick < perm_percent + mul_percent + fp_percent) begin
      op = fp_ops[$urandom_range(fp_ops.size() - 1)];
    end else begin
      op = ops[$urandom_range(ops.size() - 1)];
    end
    if (!op_built(op)) op = ops[$urandom_range(ops.size() - 1)];

    // FP16 arithmetic runs at SEW 16 only
    if (op.fp && sew != 16) begin
      force_sew16 = 1'b1;
      emit_config();
      force_sew16 = 1'b0;
    end

    // Shapes that need a wider element or a legal wide group
    if ((op.kind inside {KIND_WIDE, KIND_WIDE_W, KIND_NARROW, KIND_REDUCE_WIDE})
        && (sew > 16 || lmul_log2 > 2)) begin
      op = ops[0];
    end

    do begin
      form = 1 << $urandom_range(2);
    end while ((op.forms & form) == 0);
    if (op.fp) funct3 = (form == FORM_VV) ? F3_OPFVV : F3_OPFVF;
    else if (op.opm) funct3 = (form == FORM_VV) ? F3_OPMVV : F3_OPMVX;
    else funct3 = (form == FORM_VV) ? F3_OPIVV : (form == FORM_VX) ? F3_OPIVX : F3_OPIVI;

    narrow_regs = regs_of(lmul_log2);
    wide_regs   = regs_of(lmul_log2 + 1);
    vm          = ($urandom_range(99) < mask_percent) ? 1'b0 : 1'b1;
    illegal     = ($urandom_range(99) < illegal_percent);

    case (op.kind)
      KIND_SINGLE, KIND_UNARY: begin
        vd  = pick_group(narrow_regs, !vm);
        vs2 = pick_group(narrow_regs, 1'b0);
        vs1 = pick_group(narrow_regs, 1'b0);
      end
      KIND_CARRY: begin
        vm  = 1'b0;
        vd  = pick_group(narrow_regs, 1'b1);
        vs2 = pick_group(narrow_regs, 1'b0);
        vs1 = pick_group(narrow_regs, 1'b0);
      end
      KIND_CARRY_OUT, KIND_MASK_OUT: begin
        vs2 = pick_group(narrow_regs, 1'b0);
        vs1 = pick_group(narrow_regs, 1'b0);
        case ($urandom_range(3))
          0:       vd = vs2;
          1:       vd = (form == FORM_VV) ? vs1 : vs2;
          default: begin
            vd = pick_apart(1, vs2, narrow_regs, 1'b0, 1'b0);
            if (form == FORM_VV && overlaps(vd, 1, vs1, narrow_regs)) vd = vs1;
          end
        endcase
        if (op.kind == KIND_CARRY_OUT && !vm && vd == 0) vm = 1'b1;
      end
      KIND_WIDE: begin
        vd  = pick_group(wide_regs, !vm);
        vs2 = pick_apart(narrow_regs, vd, wide_regs, 1'b0, lmul_log2 >= 0 && $urandom_range(3) == 0);
        vs1 = pick_apart(narrow_regs, vd, wide_regs, 1'b0, 1'b0);
      end
      KIND_WIDE_W: begin
        vd  = pick_group(wide_regs, !vm);
        vs2 = ($urandom_range(1) == 0) ? vd : pick_group(wide_regs, 1'b0);
        vs1 = pick_apart(narrow_regs, vd, wide_regs, 1'b0, lmul_log2 >= 0 && $urandom_range(3) == 0);
      end
      KIND_NARROW: begin
        vs2 = pick_group(wide_regs, 1'b0);
        vd  = ($urandom_range(2) == 0 && !(vs2 == 0 && !vm)) ? vs2 : pick_apart(narrow_regs, vs2, wide_regs, !vm, 1'b0);
        vs1 = pick_group(narrow_regs, 1'b0);
      end
      KIND_EXTEND: begin
        int unsigned factor_log2 = (sew == 32) ? $urandom_range(2, 1) : 1;
        if (sew == 8) begin
          op = ops[0];
          funct3 = F3_OPIVV;
          vd  = pick_group(narrow_regs, !vm);
          vs2 = pick_group(narrow_regs, 1'b0);
          vs1 = pick_group(narrow_regs, 1'b0);
        end else begin
          vd  = pick_group(narrow_regs, !vm);
          vs2 = pick_apart(regs_of(lmul_log2 - int'(factor_log2)), vd, narrow_regs, 1'b0, 1'b0);
          vs1 = ((factor_log2 == 2) ? 4 : 6) + $urandom_range(1);
        end
      end
      KIND_MASK_LOGIC: begin
        vm  = 1'b1;
        vd  = $urandom_range(31);
        vs2 = $urandom_range(31);
        vs1 = $urandom_range(31);
      end
      default: begin
        vd  = $urandom_range(31);
        vs1 = $urandom_range(31);
        vs2 = pick_group(narrow_regs, 1'b0);
      end
    endcase

    // Illegal variants that every RVV implementation rejects
    if (illegal) begin
      if (narrow_regs > 1 && op.kind inside {KIND_SINGLE, KIND_UNARY}) begin
        vd = vd | 1;
      end else if (op.kind inside {KIND_SINGLE, KIND_CARRY, KIND_WIDE, KIND_WIDE_W}) begin
        vm = 1'b0;
        vd = 0;
      end else if (op.kind inside {KIND_REDUCE, KIND_REDUCE_WIDE}) begin
        emit(enc_csr(3'b101, 0, 12'h008, $urandom_range(7, 1)));
      end
    end else begin
      maybe_vstart(!arith_vstart || op.kind inside {KIND_REDUCE, KIND_REDUCE_WIDE});
    end

    case (form)
      FORM_VV: src1 = (op.kind == KIND_UNARY) ? op.code : 5'(vs1);
      FORM_VX: src1 = op.fp ? 5'($urandom()) : 5'($urandom_range(REG_LAST, 0));
      default: src1 = 5'($urandom());
    endcase

    emit(enc_opv(op.funct6, vm, 5'(vs2), src1, funct3, 5'(vd)));

    // The trap leaves vstart set, which would skip the first elements of the
    // next instruction, such as the index masking in front of an indexed access
    if (illegal && op.kind inside {KIND_REDUCE, KIND_REDUCE_WIDE}) emit(enc_csr(3'b101, 0, 12'h008, 0));
  endfunction

  // ===========================================================================
  // Permutation and mask scans
  // ===========================================================================

  // Returns 0 when the drawn instruction is not in the release
  protected function bit emit_permute();
    int unsigned regs = regs_of(lmul_log2);
    int unsigned vd;
    int unsigned vs2;
    int unsigned vs1;
    int unsigned count;
    bit          vm = ($urandom_range(99) < mask_percent) ? 1'b0 : 1'b1;
    bit          from_zero = 1'b0;
    bit [31:0]   word;

    vs2 = pick_group(regs, 1'b0);
    vd  = pick_apart(regs, vs2, regs, !vm, 1'b0);
    case ($urandom_range(12))
      0: begin
        case ($urandom_range(2))
          0:       word = enc_opv(6'b010111, 1'b1, 5'd0, 5'(vs2), F3_OPIVV, 5'(vd));
          1:       word = enc_opv(6'b010111, 1'b1, 5'd0, 5'($urandom_range(REG_LAST)), F3_OPIVX, 5'(vd));
          default: word = enc_opv(6'b010111, 1'b1, 5'd0, 5'($urandom()), F3_OPIVI, 5'(vd));
        endcase
      end
      1: begin
        vd   = pick_apart(regs, vs2, regs, 1'b1, 1'b0);
        word = enc_opv(6'b010111, 1'b0, 5'(vs2), 5'($urandom_range(REG_LAST)),
                       ($urandom_range(1) == 0) ? F3_OPIVX : F3_OPIVI, 5'(vd));
      end
      2: word = enc_opv(6'b001110, vm, 5'(vs2), 5'($urandom_range(REG_LAST)),
                        ($urandom_range(1) == 0) ? F3_OPIVX : F3_OPIVI, 5'(vd));
      3: word = enc_opv(6'b001111, vm, 5'(vs2), 5'($urandom_range(REG_LAST)),
                        ($urandom_range(1) == 0) ? F3_OPIVX : F3_OPIVI, 5'(vd));
      4: word = enc_opv(($urandom_range(1) == 0) ? 6'b001110 : 6'b001111, vm, 5'(vs2),
                        5'($urandom_range(REG_LAST)), F3_OPMVX, 5'(vd));
      5: begin
        vs1 = pick_apart(regs, vd, regs, 1'b0, 1'b0);
        if (overlaps(vs1, regs, vd, regs)) return 0;
        case ($urandom_range(2))
          0:       word = enc_opv(6'b001100, vm, 5'(vs2), 5'(vs1), F3_OPIVV, 5'(vd));
          1:       word = enc_opv(6'b001100, vm, 5'(vs2), 5'($urandom_range(REG_LAST)), F3_OPIVX, 5'(vd));
          default: word = enc_opv(6'b001100, vm, 5'(vs2), 5'($urandom()), F3_OPIVI, 5'(vd));
        endcase
      end
      6: begin
        vs1       = pick_apart(1, vd, regs, 1'b0, 1'b0);
        from_zero = 1'b1;
        word      = enc_opv(6'b010111, 1'b1, 5'(vs2), 5'(vs1), F3_OPMVV, 5'(vd));
      end
      7: begin
        word = ($urandom_range(1) == 0) ?
               enc_opv(6'b010000, 1'b1, 5'(vs2), 5'd0, F3_OPMVV, 5'($urandom_range(REG_LAST))) :
               enc_opv(6'b010000, 1'b1, 5'd0, 5'($urandom_range(REG_LAST)), F3_OPMVX, 5'(vd));
      end
      8: begin
        vs2       = pick_apart(1, vd, regs, 1'b0, 1'b0);
        from_zero = $urandom_range(1) == 0;
        word      = enc_opv(6'b010100, vm, from_zero ? 5'(vs2) : 5'd0, from_zero ? 5'b10000 : 5'b10001,
                            F3_OPMVV, 5'(vd));
      end
      9: begin
        from_zero = 1'b1;
        word      = enc_opv(6'b010000, vm, 5'($urandom_range(31)), ($urandom_range(1) == 0) ? 5'b10000 : 5'b10001,
                            F3_OPMVV, 5'($urandom_range(REG_LAST)));
      end
      10: begin
        vd        = $urandom_range(31, vm ? 0 : 1);
        vs2       = (vd + 1 + $urandom_range(29)) % 32;
        if (!vm && vs2 == 0) vs2 = (vd + 31) % 32;
        from_zero = 1'b1;
        word      = enc_opv(6'b010100, vm, 5'(vs2), 5'($urandom_range(3, 1)), F3_OPMVV, 5'(vd));
      end
      11: begin
        count = 1 << $urandom_range(3);
        word  = enc_opv(6'b100111, 1'b1, 5'(pick_group(count, 1'b0)), 5'(count - 1), F3_OPIVI,
                        5'(pick_group(count, 1'b0)));
      end
      default: begin
        if (sew != 16 || fp_percent == 0) return 0;
        case ($urandom_range(3))
          0:       word = enc_opv(6'b010000, 1'b1, 5'(vs2), 5'd0, F3_OPFVV, 5'($urandom()));
          1:       word = enc_opv(6'b010000, 1'b1, 5'd0, 5'($urandom()), F3_OPFVF, 5'(vd));
          2:       word = enc_opv(($urandom_range(1) == 0) ? 6'b001110 : 6'b001111, vm, 5'(vs2), 5'($urandom()),
                                  F3_OPFVF, 5'(vd));
          default: word = enc_opv(6'b010111, 1'b0, 5'(vs2), 5'($urandom()), F3_OPFVF,
                                  5'(pick_apart(regs, vs2, regs, 1'b1, 1'b0)));
        endcase
      end
    endcase

    if (!release_model.supported(word)) return 0;
    maybe_vstart(!arith_vstart || from_zero);
    emit(word);
    return 1;
  endfunction

  // ===========================================================================
  // Loads and stores
  // ===========================================================================

  protected function void emit_address(int unsigned bytes, int unsigned align);
    int unsigned span = GEN_DATA_LIMIT - GEN_DATA_BASE - 256;
    int unsigned addr;
    if ($urandom_range(99) < near_percent) span = 1024;
    addr = GEN_DATA_BASE + ($urandom_range(span - bytes) & ~(align - 1));
    emit_li(REG_ADDR, addr);
  endfunction

  protected function void emit_memory();
    bit          store = $urandom_range(2) == 0;
    int unsigned eew_log2;
    int          emul_log2;
    int unsigned regs;
    int unsigned vd;
    bit          vm;
    bit [2:0]    width;
    bit          sparse;

    if ($urandom_range(99) < modes_percent && emit_memory_mode(store)) return;
    sparse = sparse_percent > 0 && $urandom_range(99) < sparse_percent;
    if (sparse) emit_sparse_mask();
    maybe_vstart(1'b0);

    case ($urandom_range(9))
      0, 1: begin
        regs     = 1 << $urandom_range(3);
        eew_log2 = store ? 3 : $urandom_range(5, 3);
        vd       = pick_group(regs, 1'b0);
        emit_address(regs * 16, 1 << (eew_log2 - 3));
        width = (eew_log2 == 3) ? 3'b000 : (eew_log2 == 4) ? 3'b101 : 3'b110;
        emit_access(store ? enc_store(3'(regs - 1), 1'b1, 5'b01000, REG_ADDR, width, vd)
                          : enc_load(3'(regs - 1), 1'b1, 5'b01000, REG_ADDR, width, vd));
      end
      2: begin
        vd = $urandom_range(31);
        emit_address(16, 1);
        emit_access(store ? enc_store(3'd0, 1'b1, 5'b01011, REG_ADDR, 3'b000, vd)
                          : enc_load(3'd0, 1'b1, 5'b01011, REG_ADDR, 3'b000, vd));
      end
      default: begin
        do begin
          eew_log2  = $urandom_range(5, 3);
          emul_log2 = int'(eew_log2) - $clog2(sew) + lmul_log2;
        end while (emul_log2 < -3 || emul_log2 > 3);
        regs  = regs_of(emul_log2);
        vm    = sparse ? 1'b0 : ($urandom_range(99) < mask_percent) ? 1'b0 : 1'b1;
        vd    = pick_group(regs, !vm && !store);
        width = (eew_log2 == 3) ? 3'b000 : (eew_log2 == 4) ? 3'b101 : 3'b110;
        emit_address(regs * 16, 1 << (eew_log2 - 3));
        emit_access(store ? enc_store(3'd0, vm, 5'b00000, REG_ADDR, width, vd)
                          : enc_load(3'd0, vm, 5'b00000, REG_ADDR, width, vd));
      end
    endcase
  endfunction

  // Strided, indexed and fault-only-first accesses. Returns 0 when the drawn
  // mode is not in the release.
  protected function bit emit_memory_mode(bit store);
    int unsigned eew_log2;
    int          emul_log2;
    int unsigned regs;
    int unsigned index_regs;
    int unsigned vd;
    int unsigned index;
    int          stride;
    int unsigned bytes;
    int unsigned span;
    int unsigned base;
    bit          vm = ($urandom_range(99) < mask_percent) ? 1'b0 : 1'b1;
    bit [2:0]    width;
    bit [31:0]   word;
    int unsigned mode = $urandom_range(2);
    bit          sparse;

    // Fault-only-first exists for loads only
    if (mode == 2 && store) mode = 0;
    sparse = sparse_percent > 0 && $urandom_range(99) < sparse_percent;
    if (sparse) vm = 1'b0;

    if (mode == 1) begin
      // Data and index EEW are SEW, so that masked indices keep elements aligned
      eew_log2  = $clog2(sew);
      emul_log2 = int'(eew_log2) - $clog2(sew) + lmul_log2;
      if (emul_log2 < -3) return 0;
      index_regs = regs_of(emul_log2);
      regs       = regs_of(lmul_log2);
      index      = pick_group(index_regs, sparse);
      vd         = pick_apart(regs, index, index_regs, !vm && !store, 1'b0);
      width      = (eew_log2 == 3) ? 3'b000 : (eew_log2 == 4) ? 3'b101 : 3'b110;
      word       = store ? {3'd0, 1'b0, ($urandom_range(1) == 0) ? 2'b01 : 2'b11, vm, 5'(index), 5'(REG_ADDR),
                            width, 5'(vd), 7'h27}
                         : {3'd0, 1'b0, ($urandom_range(1) == 0) ? 2'b01 : 2'b11, vm, 5'(index), 5'(REG_ADDR),
                            width, 5'(vd), 7'h07};
      if (!release_model.supported(word)) return 0;

      // Indices are masked to word offsets below 1 KiB
      emit_li(REG_TEMP, 32'h3fc);
      emit(enc_opv(6'b001001, 1'b1, 5'(index), 5'(REG_TEMP), F3_OPIVX, 5'(index)));
      if (sparse) emit_sparse_mask();
      maybe_vstart(1'b0);
      emit_li(REG_ADDR, GEN_DATA_BASE + ($urandom_range(16) * 256));
      emit_access(word);
      return 1;
    end

    do begin
      eew_log2  = $urandom_range(5, 3);
      emul_log2 = int'(eew_log2) - $clog2(sew) + lmul_log2;
    end while (emul_log2 < -3 || emul_log2 > 3);
    regs  = regs_of(emul_log2);
    vd    = pick_group(regs, !vm && !store);
    width = (eew_log2 == 3) ? 3'b000 : (eew_log2 == 4) ? 3'b101 : 3'b110;
    bytes = 1 << (eew_log2 - 3);

    if (mode == 2) begin
      word = enc_load(3'd0, vm, 5'b10000, REG_ADDR, width, vd);
      if (!release_model.supported(word)) return 0;
      if (sparse) emit_sparse_mask();
      maybe_vstart(1'b0);
      emit_address(regs * 16, bytes);
      emit_access(word);
      return 1;
    end

    // Stride of zero, one element, a negative or a wider multiple of the element
    case ($urandom_range(3))
      0:       stride = 0;
      1:       stride = int'(bytes);
      2:       stride = -int'(bytes) * int'($urandom_range(4, 1));
      default: stride = int'(bytes) * int'($urandom_range(16, 2));
    endcase
    word = {3'd0, 1'b0, 2'b10, vm, 5'(REG_TEMP), 5'(REG_ADDR), width, 5'(vd), store ? 7'h27 : 7'h07};
    if (!release_model.supported(word)) return 0;
    span = ((stride < 0) ? -stride : stride) * 128 + bytes;
    base = GEN_DATA_BASE + ((stride < 0) ? span : 0) + ($urandom_range(1024) & ~(bytes - 1));
    if (sparse) emit_sparse_mask();
    maybe_vstart(1'b0);
    emit_li(REG_TEMP, 32'(stride));
    emit_li(REG_ADDR, base);
    emit_access(word);
    return 1;
  endfunction

  // A mask with no active element, one in 16 or one in 64, stored to the mask
  // line by scalar stores and loaded into v0 ahead of a masked access. The
  // load goes without a fault hint, and it comes before any vstart write,
  // which it would otherwise take.
  protected function void emit_sparse_mask();
    int unsigned density = $urandom_range(2);
    int unsigned bit_num = $urandom_range(15);
    bit [31:0]   value;

    emit_li(REG_ADDR, GEN_MASK_LINE);
    for (int unsigned word = 0; word < 4; word++) begin
      case (density)
        0:       value = 0;
        1:       value = (32'h1 << bit_num) | (32'h1 << (bit_num + 16));
        default: value = word[0] ? 32'h0 : 32'h1 << (bit_num + 16 * word[1]);
      endcase
      if (value == 0) begin
        emit({7'd0, 5'd0, 5'(REG_ADDR), 3'b010, 5'(4 * word), 7'h23});
      end else begin
        emit_li(REG_TEMP, value);
        emit({7'd0, 5'(REG_TEMP), 5'(REG_ADDR), 3'b010, 5'(4 * word), 7'h23});
      end
    end
    emit(enc_load(3'd0, 1'b1, 5'b01011, REG_ADDR, 3'b000, 0));
  endfunction

  // ===========================================================================
  // Encoding
  // ===========================================================================

  protected function void emit(bit [31:0] word);
    mem.write32(pc, word);
    pc += 4;
    instructions++;
    if (word[6:0] inside {7'h57, 7'h07, 7'h27} || (word[6:0] == 7'h73 && word[13:12] != 2'b00 &&
        word[31:20] inside {12'h001, 12'h002, 12'h003, 12'h008, 12'h009, 12'h00a, 12'h00f, 12'hc20, 12'hc21})) begin
      vectors++;
    end
  endfunction

  // A load or store, behind a fault hint for a share of them
  protected function void emit_access(bit [31:0] word);
    bit          fault_first = word[6:0] == 7'h07 && word[27:26] == 2'b00 && word[24:20] == 5'b10000;
    int unsigned pick;
    int unsigned kind;

    if (fault_percent + trim_percent + bus_err_percent > 0) begin
      pick = $urandom_range(99);
      if (pick < fault_percent) begin
        // Half of the faults of wider elements are misaligned bases, because
        // an element of one byte cannot be misaligned
        kind = $urandom_range(3);
        if (kind == 3) kind = (word[14:12] == 3'b000) ? FAULT_DENY_ALL : FAULT_MISALIGN;
        else if (kind == 2 && word[14:12] == 3'b000) kind = FAULT_DENY_INSIDE;
      end else if (fault_first && trim_percent > 0 && $urandom_range(99) < trim_percent) begin
        // Trims are a share of the fault-only-first loads alone, drawn apart
        // from the pick, so that a trim share of 100 leaves room for errors
        kind = FAULT_TRIM;
      end else if (pick < fault_percent + bus_err_percent) begin
        kind = FAULT_BUS_ERROR;
      end else begin
        kind = 8;
      end
      if (kind < 8) emit(enc_addi(0, 0, int'(HINT_FAULT + 32 * kind + $urandom_range(31))) | 32'h0000_2000);
    end
    emit(word);
  endfunction

  protected function void emit_li(int unsigned rd, bit [31:0] value);
    bit [19:0] upper = 20'((value + 32'h800) >> 12);
    if ($signed(value) >= -2048 && $signed(value) < 2048) begin
      emit(enc_addi(rd, 0, int'($signed(value))));
    end else begin
      emit({upper, 5'(rd), 7'h37});
      if (value[11:0] != 0) emit(enc_addi(rd, rd, int'($signed(value[11:0]))));
    end
  endfunction

  protected function bit [31:0] enc_opv(bit [5:0] funct6, bit vm, bit [4:0] vs2, bit [4:0] src1,
                                        bit [2:0] funct3, bit [4:0] vd);
    return {funct6, vm, vs2, src1, funct3, vd, 7'h57};
  endfunction

  protected function bit [31:0] enc_load(bit [2:0] nf, bit vm, bit [4:0] lumop, int unsigned rs1,
                                         bit [2:0] width, int unsigned vd);
    return {nf, 1'b0, 2'b00, vm, lumop, 5'(rs1), width, 5'(vd), 7'h07};
  endfunction

  protected function bit [31:0] enc_store(bit [2:0] nf, bit vm, bit [4:0] sumop, int unsigned rs1,
                                          bit [2:0] width, int unsigned vs3);
    return {nf, 1'b0, 2'b00, vm, sumop, 5'(rs1), width, 5'(vs3), 7'h27};
  endfunction

  protected function bit [31:0] enc_csr(bit [2:0] funct3, int unsigned rd, bit [11:0] csr, int unsigned rs1);
    return {csr, 5'(rs1), funct3, 5'(rd), 7'h73};
  endfunction

  protected function bit [31:0] enc_addi(int unsigned rd, int unsigned rs1, int imm);
    return {12'(imm), 5'(rs1), 3'b000, 5'(rd), 7'h13};
  endfunction

  protected function bit [31:0] enc_auipc(int unsigned rd, int unsigned upper);
    return {20'(upper), 5'(rd), 7'h17};
  endfunction

  protected function bit [31:0] enc_jal(int unsigned rd, int offset);
    bit [20:1] imm = 20'(offset >>> 1);
    return {imm[20], imm[10:1], imm[11], imm[19:12], 5'(rd), 7'h6f};
  endfunction

endclass
