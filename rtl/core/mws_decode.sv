// =============================================================================
// mws_decode.sv
// Instruction word to buffer entry decode
// =============================================================================

module mws_decode
  import mws_pkg::*;
(
    input  instr_t            word,
    input  logic   [PC_W-1:0] pc,
    input  logic              fetch_error,
    output dec_t              entry
);

  // ---------------------------------------------------------------------------
  // Source enables
  // ---------------------------------------------------------------------------
  localparam logic [NUM_SRCS-1:0] SRC_NONE = 3'b000;
  localparam logic [NUM_SRCS-1:0] SRC_A = 3'b001;
  localparam logic [NUM_SRCS-1:0] SRC_AB = 3'b011;
  localparam logic [NUM_SRCS-1:0] SRC_ABC = 3'b111;

  // ---------------------------------------------------------------------------
  // Opcode table
  // ---------------------------------------------------------------------------
  iclass_e                iclass;
  ctrl_e                  ctrl;
  pipe_e                  pipe;
  logic    [NUM_SRCS-1:0] src_en;
  logic                   legal;

  always_comb begin
    iclass = CLASS_ALU;
    ctrl   = CTRL_NOP;
    pipe   = PIPE_ALU;
    src_en = SRC_AB;
    legal  = 1'b1;

    unique case (word.opcode)
      OP_NOP, OP_EXIT, OP_BAR, OP_BRA: begin
        iclass = CLASS_CTRL;
        ctrl   = ctrl_e'(word.opcode[1:0]);
        pipe   = PIPE_NONE;
        src_en = SRC_NONE;
      end

      OP_IADD, OP_ISUB, OP_IMUL, OP_AND, OP_OR, OP_XOR, OP_SHL, OP_SHR, OP_SRA, OP_IMIN, OP_IMAX,
      OP_FADD, OP_FSUB, OP_FMUL, OP_FMIN, OP_FMAX: begin
        src_en = SRC_AB;
      end
      OP_IMAD, OP_FFMA: src_en = SRC_ABC;
      OP_MOV, OP_IADDI, OP_I2F, OP_F2I: src_en = SRC_A;
      OP_MOVI, OP_S2R: src_en = SRC_NONE;

      OP_ISETP, OP_FSETP: iclass = CLASS_CMP;

      OP_RCP, OP_RSQ, OP_SIN, OP_COS, OP_EX2, OP_LG2: begin
        iclass = CLASS_SFU;
        pipe   = PIPE_SFU;
        src_en = SRC_A;
      end

      OP_LD: begin
        iclass = CLASS_LOAD;
        pipe   = PIPE_LSU;
        src_en = SRC_A;
      end

      OP_ST: begin
        iclass = CLASS_STORE;
        pipe   = PIPE_LSU;
      end

      default: legal = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Entry
  // ---------------------------------------------------------------------------
  logic faulty;

  assign faulty = fetch_error || !legal;

  always_comb begin
    entry.pc         = pc;
    entry.opcode     = word.opcode;
    entry.src[0]     = word.src0;
    entry.src[1]     = word.src1;
    entry.src[2]     = word.src2;
    entry.dst        = word.dst;
    entry.guard_neg  = word.guard_neg;
    entry.guard_pred = word.guard_pred;
    entry.imm        = word.imm;

    entry.iclass     = iclass;
    entry.ctrl       = ctrl;
    entry.pipe       = pipe;
    entry.src_en     = src_en;
    entry.dst_en     = (iclass == CLASS_ALU) || (iclass == CLASS_SFU) || (iclass == CLASS_LOAD);
    entry.dst_pred   = (iclass == CLASS_CMP);
    entry.guard_en   = word.guard_en;
    entry.fault      = FAULT_NONE;

    // Compares name a predicate in dst[2:0], so the upper bits are zeroed to
    // let every consumer compare the whole field.
    if (iclass == CLASS_CMP) begin
      entry.dst = {{(VREG_W - PREG_W) {1'b0}}, word.dst[PREG_W-1:0]};
    end

    // A faulting entry reads and writes nothing and ignores its guard, since
    // the fault is raised whatever the predicate holds.
    if (faulty) begin
      entry.iclass   = CLASS_CTRL;
      entry.ctrl     = CTRL_NOP;
      entry.pipe     = PIPE_NONE;
      entry.src_en   = SRC_NONE;
      entry.dst_en   = 1'b0;
      entry.dst_pred = 1'b0;
      entry.guard_en = 1'b0;
      entry.fault    = fetch_error ? FAULT_FETCH : FAULT_ILLEGAL;
    end
  end

endmodule
