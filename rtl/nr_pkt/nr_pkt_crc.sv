// =============================================================================
// nr_pkt_crc.sv
// CRC-32 over 64-byte beats, four stages
// =============================================================================

module nr_pkt_crc
  import nr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic advance,

    input logic              in_valid,
    input logic              in_first,
    input logic              in_last,
    input logic [       5:0] in_tail_bytes,
    input logic [DATA_W-1:0] in_data,

    output logic        out_valid,
    output logic [31:0] out_crc
);

  localparam int unsigned Chunks = 8;
  localparam int unsigned ChunkBits = DATA_W / Chunks;
  localparam int unsigned BeatBytes = DATA_W / 8;
  localparam logic [31:0] Poly = 32'hedb8_8320;

  typedef logic [31:0] crc_t;
  typedef crc_t [DATA_W-1:0] data_matrix_t;
  typedef crc_t [31:0] state_matrix_t;
  typedef state_matrix_t [5:0] rewind_matrices_t;

  // ---------------------------------------------------------------------------
  // Constant matrices
  // ---------------------------------------------------------------------------

  // The register runs from zero (reflected, as zlib without the inversions).
  // Column i of the data matrix is the register after a beat whose only set
  // bit is bit i, so the beat contribution is the XOR of selected columns.
  function automatic crc_t zero_byte(crc_t value);
    crc_t result = value;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      result = result[0] ? ((result >> 1) ^ Poly) : (result >> 1);
    end
    return result;
  endfunction

  function automatic crc_t unzero_byte(crc_t value);
    crc_t result = value;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      result = result[31] ? {result[30:0] ^ Poly[30:0], 1'b1} : {result[30:0], 1'b0};
    end
    return result;
  endfunction

  function automatic data_matrix_t make_data_matrix();
    data_matrix_t matrix;
    crc_t         column [8];
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      column[bit_index] = zero_byte(crc_t'(1) << bit_index);
    end
    for (int byte_index = BeatBytes - 1; byte_index >= 0; byte_index--) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        matrix[8*byte_index+bit_index] = column[bit_index];
        column[bit_index] = zero_byte(column[bit_index]);
      end
    end
    return matrix;
  endfunction

  function automatic crc_t apply(state_matrix_t matrix, crc_t value);
    crc_t result = '0;
    for (int column = 0; column < 32; column++) begin
      if (value[column]) begin
        result = result ^ matrix[column];
      end
    end
    return result;
  endfunction

  // Entry k undoes 2^k zero bytes, built by squaring the one-byte inverse
  function automatic rewind_matrices_t make_rewind_matrices();
    rewind_matrices_t matrices;
    for (int column = 0; column < 32; column++) begin
      matrices[0][column] = unzero_byte(crc_t'(1) << column);
    end
    for (int step = 1; step < 6; step++) begin
      for (int column = 0; column < 32; column++) begin
        matrices[step][column] = apply(matrices[step-1], matrices[step-1][column]);
      end
    end
    return matrices;
  endfunction

  localparam data_matrix_t DataMatrix = make_data_matrix();
  localparam rewind_matrices_t Rewind = make_rewind_matrices();

  // The running register enters as if XORed into the first four bytes of
  // the next beat, so its matrix is the first 32 data columns.
  function automatic state_matrix_t make_state_matrix();
    state_matrix_t matrix;
    for (int column = 0; column < 32; column++) begin
      matrix[column] = DataMatrix[column];
    end
    return matrix;
  endfunction

  localparam state_matrix_t StateMatrix = make_state_matrix();

  // ---------------------------------------------------------------------------
  // Stage 1: chunk partials
  // ---------------------------------------------------------------------------

  crc_t [Chunks-1:0] partial;
  crc_t [Chunks-1:0] partial_q;
  logic              s1_valid_q;
  logic              s1_first_q;
  logic              s1_last_q;
  logic [       5:0] s1_tail_q;

  always_comb begin
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      partial[chunk] = '0;
      for (int bit_index = 0; bit_index < ChunkBits; bit_index++) begin
        if (in_data[chunk*ChunkBits+bit_index]) begin
          partial[chunk] = partial[chunk] ^ DataMatrix[chunk*ChunkBits+bit_index];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_last_q  <= 1'b0;
      s1_tail_q  <= '0;
    end else if (advance) begin
      s1_valid_q <= in_valid;
      s1_first_q <= in_first;
      s1_last_q  <= in_last;
      s1_tail_q  <= in_tail_bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && in_valid) begin
      partial_q <= partial;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: running register
  // ---------------------------------------------------------------------------

  crc_t       state_q;
  crc_t       state_next;
  crc_t       beat_sum;
  crc_t       s2_crc_q;
  logic       s2_valid_q;
  logic [5:0] s2_tail_q;

  always_comb begin
    beat_sum = '0;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      beat_sum = beat_sum ^ partial_q[chunk];
    end
    state_next = beat_sum ^ (s1_first_q ? '0 : apply(StateMatrix, state_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= '0;
      s2_crc_q   <= '0;
      s2_valid_q <= 1'b0;
      s2_tail_q  <= '0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q && s1_last_q;
      if (s1_valid_q) begin
        state_q <= state_next;
      end
      if (s1_valid_q && s1_last_q) begin
        s2_crc_q  <= state_next;
        s2_tail_q <= s1_tail_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stages 3 and 4: rewind the zero tail
  // ---------------------------------------------------------------------------

  // A short last beat was run to its end with zero bytes. Running the
  // register back over those bytes costs six fixed matrices.
  crc_t       rewound_high;
  crc_t       rewound_low;
  crc_t       s3_crc_q;
  logic       s3_valid_q;
  logic [2:0] s3_tail_q;
  logic       s4_valid_q;
  crc_t       s4_crc_q;

  always_comb begin
    rewound_high = s2_crc_q;
    for (int step = 5; step >= 3; step--) begin
      if (s2_tail_q[step]) begin
        rewound_high = apply(Rewind[step], rewound_high);
      end
    end
    rewound_low = s3_crc_q;
    for (int step = 2; step >= 0; step--) begin
      if (s3_tail_q[step]) begin
        rewound_low = apply(Rewind[step], rewound_low);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
      s3_tail_q  <= '0;
      s3_crc_q   <= '0;
      s4_valid_q <= 1'b0;
      s4_crc_q   <= '0;
    end else if (advance) begin
      s3_valid_q <= s2_valid_q;
      s4_valid_q <= s3_valid_q;
      if (s2_valid_q) begin
        s3_crc_q  <= rewound_high;
        s3_tail_q <= s2_tail_q[2:0];
      end
      if (s3_valid_q) begin
        s4_crc_q <= ~rewound_low;
      end
    end
  end

  assign out_valid = s4_valid_q;
  assign out_crc   = s4_crc_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lint reports the reset sampled by these assertions as a synchronous use
  // of an asynchronous reset. The waiver covers the assertions only.
  // verilator lint_off SYNCASYNCNET
  tail_only_on_last :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && !in_last |-> in_tail_bytes == '0)
  else $error("nr_pkt_crc short beat before the last");

  tail_bytes_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_last && in_tail_bytes != '0 |->
      (in_data >> (DATA_W - 8 * int'(in_tail_bytes))) == '0)
  else $error("nr_pkt_crc tail bytes not zero");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
