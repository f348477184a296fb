// CRC-32 over 128-bit beats

module hr_crc32_128
  import hr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   enable,
    input  logic                   start,
    input  logic                   advance,
    input  logic [StreamWidth-1:0] data,
    output logic [           31:0] crc
);

  localparam int unsigned CrcWidth = 32;
  localparam logic [CrcWidth-1:0] Polynomial = 32'hEDB8_8320;
  localparam logic [CrcWidth-1:0] InitialState = 32'hFFFF_FFFF;
  localparam logic [CrcWidth-1:0] FinalXor = 32'hFFFF_FFFF;

  typedef logic [CrcWidth-1:0][CrcWidth-1:0] state_matrix_t;
  typedef logic [CrcWidth-1:0][StreamWidth-1:0] data_matrix_t;

  // Run the bit-serial reflected CRC, tdata[0] first
  function automatic logic [CrcWidth-1:0] serial_crc(input logic [CrcWidth-1:0] state,
                                                     input logic [StreamWidth-1:0] beat);
    logic [CrcWidth-1:0] result;
    result = state;
    for (int bit_index = 0; bit_index < StreamWidth; bit_index++) begin
      if (result[0] ^ beat[bit_index]) begin
        result = (result >> 1) ^ Polynomial;
      end else begin
        result = result >> 1;
      end
    end
    return result;
  endfunction

  // Derive the state columns of the beat transition
  function automatic state_matrix_t build_state_matrix();
    state_matrix_t matrix;
    for (int column = 0; column < CrcWidth; column++) begin
      logic [CrcWidth-1:0] image;
      image = serial_crc(CrcWidth'(1) << column, '0);
      for (int row = 0; row < CrcWidth; row++) begin
        matrix[row][column] = image[row];
      end
    end
    return matrix;
  endfunction

  // Derive the data columns of the beat transition
  function automatic data_matrix_t build_data_matrix();
    data_matrix_t matrix;
    for (int column = 0; column < StreamWidth; column++) begin
      logic [CrcWidth-1:0] image;
      image = serial_crc('0, StreamWidth'(1) << column);
      for (int row = 0; row < CrcWidth; row++) begin
        matrix[row][column] = image[row];
      end
    end
    return matrix;
  endfunction

  localparam state_matrix_t StateMatrix = build_state_matrix();
  localparam data_matrix_t DataMatrix = build_data_matrix();
  localparam logic [CrcWidth-1:0] StartImage = serial_crc(InitialState, '0);

  logic                start_s1_q;
  logic                advance_s1_q;
  logic [CrcWidth-1:0] data_term_s1_q;
  logic [CrcWidth-1:0] data_term_d;
  logic [CrcWidth-1:0] state_term;
  logic [CrcWidth-1:0] state_q;

  // Fold the beat into 32 parity terms
  // This is registered one cycle ahead of the state update to keep the 128-input XOR trees out
  // of the state feedback loop.
  always_comb begin
    for (int row = 0; row < CrcWidth; row++) begin
      data_term_d[row] = ^(data & DataMatrix[row]);
      state_term[row]  = ^(state_q & StateMatrix[row]);
    end
  end

  // Register the control and the data terms
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_s1_q   <= 1'b0;
      advance_s1_q <= 1'b0;
    end else if (enable) begin
      start_s1_q   <= start;
      advance_s1_q <= advance;
    end
  end

  always_ff @(posedge clk) begin
    if (enable && advance) begin
      data_term_s1_q <= data_term_d;
    end
  end

  // Update the running state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= InitialState;
    end else if (enable) begin
      if (start_s1_q && advance_s1_q) begin
        state_q <= StartImage ^ data_term_s1_q;
      end else if (start_s1_q) begin
        state_q <= InitialState;
      end else if (advance_s1_q) begin
        state_q <= state_term ^ data_term_s1_q;
      end
    end
  end

  assign crc = state_q ^ FinalXor;

endmodule
