module itc_sts_aes
  import itc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             start,
    input logic             abort,
    input logic [AES_W-1:0] key,
    input logic [AES_W-1:0] block_in,

    output logic             busy,
    output logic             done,
    output logic [AES_W-1:0] block_out
);

  localparam int unsigned BYTES = AES_W / 8;
  localparam int unsigned ROUNDS = 10;
  localparam int unsigned ROUND_W = 4;

  typedef logic [BYTES-1:0][7:0] bytes_t;

  bytes_t               state;
  bytes_t               round_key;
  logic   [        7:0] rcon;
  logic   [ROUND_W-1:0] round;
  logic                 last_round;

  bytes_t               substituted;
  bytes_t               shifted;
  bytes_t               mixed;
  bytes_t               state_next;
  bytes_t               key_bytes;
  bytes_t               key_next;
  logic   [        7:0] key_word_substitute[4];

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // byte i of a 128-bit value is bits [127-8i -: 8], state byte r + 4c is row r of column c
  function automatic bytes_t to_bytes(input logic [AES_W-1:0] value);
    bytes_t result;
    for (int i = 0; i < BYTES; i++) begin
      result[i] = value[AES_W-1-8*i-:8];
    end
    return result;
  endfunction

  function automatic logic [AES_W-1:0] from_bytes(input bytes_t value);
    logic [AES_W-1:0] result;
    for (int i = 0; i < BYTES; i++) begin
      result[AES_W-1-8*i-:8] = value[i];
    end
    return result;
  endfunction

  assign key_bytes  = round_key;
  assign last_round = round == ROUND_W'(ROUNDS);

  // sub bytes
  for (genvar i = 0; i < BYTES; i++) begin : g_state_sbox
    itc_sts_sbox u_sbox (
        .value     (state[i]),
        .substitute(substituted[i])
    );
  end

  // shift rows
  always_comb begin
    for (int row = 0; row < 4; row++) begin
      for (int column = 0; column < 4; column++) begin
        shifted[row+4*column] = substituted[row+4*((column+row)%4)];
      end
    end
  end

  // mix columns
  always_comb begin
    for (int column = 0; column < 4; column++) begin
      logic [7:0] a0, a1, a2, a3;
      a0 = shifted[4*column];
      a1 = shifted[4*column+1];
      a2 = shifted[4*column+2];
      a3 = shifted[4*column+3];
      mixed[4*column] = xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3;
      mixed[4*column+1] = a0 ^ xtime(a1) ^ xtime(a2) ^ a2 ^ a3;
      mixed[4*column+2] = a0 ^ a1 ^ xtime(a2) ^ xtime(a3) ^ a3;
      mixed[4*column+3] = xtime(a0) ^ a0 ^ a1 ^ a2 ^ xtime(a3);
    end
  end

  // key expansion, one round key per cycle
  for (genvar i = 0; i < 4; i++) begin : g_key_sbox
    itc_sts_sbox u_sbox (
        .value     (key_bytes[12+(i+1)%4]),
        .substitute(key_word_substitute[i])
    );
  end

  always_comb begin
    key_next[0] = key_bytes[0] ^ key_word_substitute[0] ^ rcon;
    for (int i = 1; i < 4; i++) begin
      key_next[i] = key_bytes[i] ^ key_word_substitute[i];
    end
    for (int i = 4; i < BYTES; i++) begin
      key_next[i] = key_bytes[i] ^ key_next[i-4];
    end
  end

  always_comb begin
    for (int i = 0; i < BYTES; i++) begin
      state_next[i] = (last_round ? shifted[i] : mixed[i]) ^ key_next[i];
    end
  end

  // round sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
    end else begin
      done <= busy && last_round && !start && !abort;
      if (start) begin
        busy <= 1'b1;
      end else if (abort || last_round) begin
        busy <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      state     <= to_bytes(block_in ^ key);
      round_key <= to_bytes(key);
      rcon      <= 8'h01;
      round     <= ROUND_W'(1);
    end else if (busy) begin
      state     <= state_next;
      round_key <= key_next;
      rcon      <= xtime(rcon);
      round     <= round + ROUND_W'(1);
    end
  end

  assign block_out = from_bytes(state);

endmodule
