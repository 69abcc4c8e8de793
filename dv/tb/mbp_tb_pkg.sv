// ============================================================================
// mbp_tb_pkg.sv  Testbench constants, error log and hex reader
// ============================================================================

package mbp_tb_pkg;

  // ==========================================================================
  // AXI responses
  // ==========================================================================
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [2:0] SIZE_16_BYTES = 3'd4;

  // ==========================================================================
  // Host address map
  // ==========================================================================
  localparam logic [17:0] HOST_ITCM_BASE = 18'h0_0000;
  localparam logic [17:0] HOST_DTCM_BASE = 18'h1_0000;
  localparam int unsigned ITCM_WORDS = 16384;
  localparam int unsigned DTCM_WORDS = 2048;

  localparam logic [17:0] HOST_GLB_BASE = 18'h2_0000;
  localparam logic [17:0] HOST_GLB_ID = HOST_GLB_BASE + 18'h000;
  localparam logic [17:0] HOST_GLB_BUILD = HOST_GLB_BASE + 18'h004;
  localparam logic [17:0] HOST_GLB_CTRL = HOST_GLB_BASE + 18'h008;
  localparam logic [31:0] GLB_ID_VALUE = 32'h4D42_5001;
  localparam int unsigned CTRL_CORE_RST = 0;
  localparam int unsigned BUILD_HAS_DFE = 0;
  localparam int unsigned BUILD_HAS_CGEN = 1;
  localparam int unsigned BUILD_HAS_BUTTERFLY = 2;

  localparam logic [17:0] HOST_MBX_BASE = 18'h2_8000;
  localparam logic [17:0] HOST_MBX_H2C_MSG0 = HOST_MBX_BASE + 18'h00;
  localparam logic [17:0] HOST_MBX_C2H_MSG0 = HOST_MBX_BASE + 18'h10;

  // ==========================================================================
  // AXI4-Lite write ordering
  // ==========================================================================
  typedef enum int {
    ORDER_TOGETHER,
    ORDER_AW_FIRST,
    ORDER_W_FIRST
  } write_order_e;

  // ==========================================================================
  // Controller cycle count
  // ==========================================================================

  // Cycle 0 is the first cycle after the core reset ends, as in the commit
  // log. At a clock edge core_count holds the number of the cycle that ends
  // there, and core_running whether the core was out of reset in it.
  longint core_count = 0;
  bit core_running = 1'b0;

  // ==========================================================================
  // Error log
  // ==========================================================================
  int unsigned error_count = 0;
  int unsigned expected_error_hits = 0;
  string first_error = "";
  string expected_errors[$];

  function automatic bit contains(input string text, input string pattern);
    if (pattern.len() == 0) return 1'b1;
    for (int position = 0; position + pattern.len() <= text.len(); position++) begin
      if (text.substr(position, position + pattern.len() - 1) == pattern) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A negative test arms the message it provokes, so the check is seen to
  // fire without failing the run.
  function automatic void expect_error(input string pattern);
    expected_errors.push_back(pattern);
  endfunction

  function automatic int unsigned pending_expected_errors();
    return expected_errors.size();
  endfunction

  function automatic void note_error(input string message);
    if (expected_errors.size() > 0 && contains(message, expected_errors[0])) begin
      void'(expected_errors.pop_front());
      expected_error_hits++;
      $display("expected error: %s", message);
      return;
    end
    if (error_count == 0) first_error = message;
    error_count++;
    $error("%s", message);
  endfunction

  // ==========================================================================
  // Hex image reader
  // ==========================================================================
  typedef logic [127:0] hex_word_t;

  function automatic bit hex_nibble(input byte character, output logic [3:0] nibble);
    if (character >= "0" && character <= "9") nibble = character[3:0];
    else if (character >= "a" && character <= "f") nibble = character[3:0] + 4'd9;
    else if (character >= "A" && character <= "F") nibble = character[3:0] + 4'd9;
    else if (character == "x" || character == "X") nibble = 4'bxxxx;
    else if (character == "z" || character == "Z") nibble = 4'bzzzz;
    else return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit parse_hex(input string token, input int unsigned max_digits,
                                   output hex_word_t value);
    int unsigned digits = 0;
    logic [3:0] nibble;
    value = '0;
    for (int position = 0; position < token.len(); position++) begin
      if (token.getc(position) == "_") continue;
      if (!hex_nibble(token.getc(position), nibble)) return 1'b0;
      digits++;
      if (digits > max_digits) return 1'b0;
      value = {value[123:0], nibble};
    end
    return digits > 0;
  endfunction

  function automatic bit is_space(input byte character);
    return character == " " || character == "\t" || character == "\n" || character == "\r";
  endfunction

  // Reads a file in the text format of $readmemh: whitespace separated hex
  // words, @ followed by a hex word index, and // or /* */ comments. Returns
  // the number of words, or -1 after an error.
  function automatic int read_hex_file(input string path, input int unsigned word_bits,
                                       ref hex_word_t image[longint unsigned]);
    int file;
    int line_number = 0;
    int words = 0;
    bit in_comment = 1'b0;
    longint unsigned index = 0;
    string line;
    string token;
    hex_word_t value;

    file = $fopen(path, "r");
    if (file == 0) begin
      note_error($sformatf("cannot open hex file '%s'", path));
      return -1;
    end

    while ($fgets(
        line, file
    ) > 0) begin
      int position = 0;
      line_number++;
      while (position < line.len()) begin
        int  start;
        byte character = line.getc(position);
        byte following = (position + 1 < line.len()) ? line.getc(position + 1) : 8'd0;

        if (in_comment) begin
          if (character == "*" && following == "/") begin
            in_comment = 1'b0;
            position += 2;
          end else begin
            position++;
          end
          continue;
        end
        if (is_space(character)) begin
          position++;
          continue;
        end
        if (character == "/" && following == "/") break;
        if (character == "/" && following == "*") begin
          in_comment = 1'b1;
          position += 2;
          continue;
        end

        start = position;
        while (position < line.len() && !is_space(line.getc(position))) position++;
        token = line.substr(start, position - 1);

        if (token.getc(0) == "@") begin
          if (!parse_hex(token.substr(1, token.len() - 1), 16, value) || $isunknown(value)) begin
            note_error($sformatf("%s:%0d: bad address '%s'", path, line_number, token));
            $fclose(file);
            return -1;
          end
          index = longint'(value[63:0]);
        end else begin
          if (!parse_hex(token, word_bits / 4, value)) begin
            note_error($sformatf("%s:%0d: bad word '%s'", path, line_number, token));
            $fclose(file);
            return -1;
          end
          image[index] = value;
          index++;
          words++;
        end
      end
    end

    $fclose(file);
    if (in_comment) begin
      note_error($sformatf("%s: comment not closed", path));
      return -1;
    end
    return words;
  endfunction

endpackage
