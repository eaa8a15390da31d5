module glg_amo_alu
  import glg_pkg::*;
#(
    localparam int WORD_W  = 32,
    localparam int DWORD_W = 64,
    localparam int WORDS   = DATA_W / WORD_W,
    localparam int DWORDS  = DATA_W / DWORD_W
) (
    input amo_op_e op,
    input logic dword,
    input logic [SECTOR_LOG2-1:0] offset,
    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W-1:0] old_sector,
    output logic [DATA_W-1:0] new_sector,
    output logic [BUSER_W-1:0] old_value,
    output logic malformed
);

  logic [$clog2(WORDS)-1:0] word_lane;
  logic [$clog2(DWORDS)-1:0] dword_lane;
  logic [$clog2(WORDS)-1:0] swap_word_lane;
  logic [$clog2(DWORDS)-1:0] swap_dword_lane;
  logic [WORD_W-1:0] old_word;
  logic [WORD_W-1:0] operand_word;
  logic [WORD_W-1:0] swap_word;
  logic [DWORD_W-1:0] old_dword;
  logic [DWORD_W-1:0] operand_dword;
  logic [DWORD_W-1:0] swap_dword;
  logic sign_extend;
  logic [DWORD_W-1:0] current;
  logic [DWORD_W-1:0] operand;
  logic [DWORD_W-1:0] swap_value;
  logic [DWORD_W-1:0] sum;
  logic less;
  logic equal;
  logic [DWORD_W-1:0] result;

  // operand lanes, with the compare-and-swap value 16 bytes above, wrapping in the sector
  assign word_lane = offset[SECTOR_LOG2-1:2];
  assign dword_lane = offset[SECTOR_LOG2-1:3];
  assign swap_word_lane = word_lane ^ ($clog2(WORDS))'(WORDS / 2);
  assign swap_dword_lane = dword_lane ^ ($clog2(DWORDS))'(DWORDS / 2);
  assign old_word = old_sector[word_lane*WORD_W+:WORD_W];
  assign operand_word = wdata[word_lane*WORD_W+:WORD_W];
  assign swap_word = wdata[swap_word_lane*WORD_W+:WORD_W];
  assign old_dword = old_sector[dword_lane*DWORD_W+:DWORD_W];
  assign operand_dword = wdata[dword_lane*DWORD_W+:DWORD_W];
  assign swap_dword = wdata[swap_dword_lane*DWORD_W+:DWORD_W];

  // 32-bit operations run on extended values
  assign sign_extend = (op == AMO_SMIN) || (op == AMO_SMAX);
  assign current = dword ? old_dword : {{WORD_W{sign_extend && old_word[WORD_W-1]}}, old_word};
  assign operand = dword ? operand_dword
                         : {{WORD_W{sign_extend && operand_word[WORD_W-1]}}, operand_word};
  assign swap_value = dword ? swap_dword : {{WORD_W{1'b0}}, swap_word};

  // one comparator serves both signed and unsigned orders
  assign sum = current + operand;
  assign less = {current[DWORD_W-1] ^ sign_extend, current[DWORD_W-2:0]}
              < {operand[DWORD_W-1] ^ sign_extend, operand[DWORD_W-2:0]};
  assign equal = current == operand;

  always_comb begin
    case (op)
      AMO_ADD: result = sum;
      AMO_SMIN, AMO_UMIN: result = less ? current : operand;
      AMO_SMAX, AMO_UMAX: result = less ? operand : current;
      AMO_SWAP: result = operand;
      AMO_CAS: result = equal ? swap_value : current;
      default: result = current;
    endcase
  end

  always_comb begin
    new_sector = old_sector;
    if (dword) begin
      new_sector[dword_lane*DWORD_W+:DWORD_W] = result;
    end else begin
      new_sector[word_lane*WORD_W+:WORD_W] = result[WORD_W-1:0];
    end
  end

  assign old_value = dword ? old_dword : {{WORD_W{1'b0}}, old_word};

  always_comb begin
    malformed = !(op inside {AMO_ADD, AMO_SMIN, AMO_SMAX, AMO_UMIN, AMO_UMAX, AMO_SWAP, AMO_CAS});
    if (dword ? (offset[2:0] != '0) : (offset[1:0] != '0)) begin
      malformed = 1'b1;
    end
  end

endmodule
