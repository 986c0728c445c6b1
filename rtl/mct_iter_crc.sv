// CRC over 32 decisions a cycle
//
// Thirty-two serial steps of r -> (r << 1) xor (r[23] xor bit ? poly : 0) are
// linear in r and the data, and every column of that map is one of the states
// s(n) = C^n·poly of the zero-input register. The new register is the xor of
// s(8 + j) for every set bit j of r and of s(31 - t) for every set data bit t.
// We run the register from poly for 31 steps to fill the table, four a cycle.
module mct_iter_crc
  import mct_pkg::*;
  import mct_iter_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic prepare,
    input logic [CrcW-1:0] poly,
    output logic ready,

    input logic clear,
    input logic in_valid,
    input logic [ChunkBits-1:0] in_data,
    output logic zero
);

  localparam int unsigned StepsPerCycle = 4;
  localparam int unsigned TableSize = ChunkBits;
  localparam int unsigned FillCycles = TableSize / StepsPerCycle;
  localparam int unsigned FillW = $clog2(FillCycles + 1);

  logic [CrcW-1:0] table_q[TableSize];
  logic [CrcW-1:0] poly_q;
  logic [FillW-1:0] fill_q;
  logic [CrcW-1:0] remainder_q;

  function automatic logic [CrcW-1:0] step(logic [CrcW-1:0] value, logic [CrcW-1:0] feedback);
    return {value[CrcW-2:0], 1'b0} ^ (value[CrcW-1] ? feedback : '0);
  endfunction

  // Table fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else if (prepare) begin
      fill_q <= FillW'(FillCycles);
    end else if (fill_q != '0) begin
      fill_q <= fill_q - 1'b1;
    end
  end

  // The register of the last entry filled so far runs on four steps a cycle
  logic [CrcW-1:0] run_q;
  logic [FillW-1:0] fill_index;
  logic [StepsPerCycle-1:0][CrcW-1:0] run_steps;

  assign fill_index = FillW'(FillCycles) - fill_q;

  for (genvar offset = 0; offset < StepsPerCycle; offset++) begin : g_step
    if (offset == 0) begin : g_first
      assign run_steps[offset] = step(run_q, poly_q);
    end else begin : g_next
      assign run_steps[offset] = step(run_steps[offset-1], poly_q);
    end
  end

  always_ff @(posedge clk) begin
    if (prepare) begin
      poly_q <= poly;
      run_q <= poly;
      table_q[0] <= poly;
    end else if (fill_q != '0) begin
      run_q <= run_steps[StepsPerCycle-1];
      for (int offset = 0; offset < StepsPerCycle; offset++) begin
        if (int'(fill_index) * StepsPerCycle + offset + 1 < TableSize) begin
          table_q[int'(fill_index)*StepsPerCycle+offset+1] <= run_steps[offset];
        end
      end
    end
  end

  assign ready = (fill_q == '0);

  // Word update
  logic [CrcW-1:0] remainder_next;

  always_comb begin
    remainder_next = '0;
    for (int j = 0; j < CrcW; j++) begin
      if (remainder_q[j]) remainder_next = remainder_next ^ table_q[ChunkBits-CrcW+j];
    end
    for (int t = 0; t < ChunkBits; t++) begin
      if (in_data[t]) remainder_next = remainder_next ^ table_q[ChunkBits-1-t];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      remainder_q <= '0;
    end else if (clear) begin
      remainder_q <= '0;
    end else if (in_valid) begin
      remainder_q <= remainder_next;
    end
  end

  assign zero = (remainder_q == '0);

endmodule
