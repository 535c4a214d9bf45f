module eb_io_alu
  import eb_pkg::*;
(
    input  logic  [   AtopW-1:0] atop_i,
    input  logic  [         2:0] size_i,
    input  logic  [BeatOffW-1:0] offset_i,
    input  data_t                old_i,
    input  data_t                operand_i,
    output data_t                new_o,
    output strb_t                strb_o,
    output logic                 write_o,
    output logic                 returns_o
);

  localparam int unsigned WordW = 64;

  typedef logic [WordW-1:0] word_t;

  atop_class_e                atop_class;
  amo_op_e                    op;
  logic                       compare;
  logic                       swap;
  logic        [         2:0] elem_size;
  logic        [  BeatOffW:0] elem_bytes;
  logic        [BeatOffW-1:0] swap_offset;
  word_t                      mask;
  word_t                      sign;
  word_t                      old_word;
  word_t                      opnd_word;
  word_t                      swap_word;
  word_t                      old_sx;
  word_t                      opnd_sx;
  word_t                      result;
  logic                       signed_less;
  logic                       unsigned_less;

  assign atop_class = atop_class_e'(atop_i[5:4]);
  assign op = amo_op_e'(atop_i[2:0]);
  assign compare = (atop_i == AtopCompare);
  assign swap = (atop_i == AtopSwap);

  // a compare carries two elements, so its element is half the beat size
  assign elem_size = compare ? size_i - 3'd1 : size_i;
  assign elem_bytes = (BeatOffW + 1)'(1) << elem_size;
  assign swap_offset = offset_i ^ elem_bytes[BeatOffW-1:0];

  always_comb begin
    mask = '0;
    for (int b = 0; b < WordW / 8; b++) begin
      if (b < 32'(elem_bytes)) begin
        mask[8*b+:8] = 8'hff;
      end
    end
    sign = (mask >> 1) ^ mask;
  end

  assign old_word = word_t'(old_i >> (8 * offset_i)) & mask;
  assign opnd_word = word_t'(operand_i >> (8 * offset_i)) & mask;
  assign swap_word = word_t'(operand_i >> (8 * swap_offset)) & mask;
  assign old_sx = ((old_word & sign) != '0) ? (old_word | ~mask) : old_word;
  assign opnd_sx = ((opnd_word & sign) != '0) ? (opnd_word | ~mask) : opnd_word;
  assign signed_less = $signed(old_sx) < $signed(opnd_sx);
  assign unsigned_less = old_word < opnd_word;

  always_comb begin
    result = opnd_word;
    if (compare) begin
      result = swap_word;
    end else if (!swap) begin
      unique case (op)
        AmoAdd:  result = old_word + opnd_word;
        AmoClr:  result = old_word & ~opnd_word;
        AmoEor:  result = old_word ^ opnd_word;
        AmoSet:  result = old_word | opnd_word;
        AmoSmax: result = signed_less ? opnd_word : old_word;
        AmoSmin: result = signed_less ? old_word : opnd_word;
        AmoUmax: result = unsigned_less ? opnd_word : old_word;
        AmoUmin: result = unsigned_less ? old_word : opnd_word;
        default: result = opnd_word;
      endcase
    end
    result = result & mask;
  end

  // new beat with the element replaced in its lanes
  data_t result_beat;
  strb_t elem_strb;

  assign result_beat = data_t'(result) << (8 * offset_i);

  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      elem_strb[b] = (b < WordW / 8) && mask[8*(b%(WordW/8))];
    end
  end

  assign strb_o = elem_strb << offset_i;

  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      new_o[8*b+:8] = strb_o[b] ? result_beat[8*b+:8] : old_i[8*b+:8];
    end
  end

  assign write_o   = !compare || (old_word == opnd_word);
  assign returns_o = (atop_class == AtopLoad) || (atop_class == AtopOther);

endmodule
