// Vector file formats

package tb_vector_pkg;
  import ery_pkg::*;

  typedef string string_q[$];

  // Link fault codes of the X command
  localparam int FAULT_NONE = 0;
  localparam int FAULT_PAYLOAD_CRC = 1;
  localparam int FAULT_HEADER_CRC = 2;
  localparam int FAULT_BCID = 3;
  localparam int FAULT_LINK_ID = 4;
  localparam int FAULT_SOURCE = 5;
  localparam int FAULT_NOT_SENT = 6;
  localparam int FAULT_EXTRA_START = 7;
  localparam int FAULT_GAP = 8;
  localparam int FAULT_STRAY_STARTS = 9;
  localparam int FAULT_LAST = FAULT_STRAY_STARTS;

  localparam int HEX_MAX_DIGITS = 32;
  localparam int TIMING_WORD_DIGITS = NUM_ROWS / 4;
  localparam byte CHAR_TAB = 8'd9;
  localparam byte CHAR_NEWLINE = 8'd10;
  localparam byte CHAR_RETURN = 8'd13;
  localparam byte CHAR_SPACE = 8'd32;
  localparam int CODE_ZERO = 48;
  localparam int CODE_NINE = 57;
  localparam int CODE_UPPER_A = 65;
  localparam int CODE_UPPER_F = 70;
  localparam int CODE_LOWER_A = 97;
  localparam int CODE_LOWER_F = 102;
  localparam int CODE_UPPER_X = 88;
  localparam int CODE_LOWER_X = 120;
  localparam int DIGIT_DONT_CARE = 16;

  // Read a text file into lines, joining chunks of lines longer than the reader's buffer
  task automatic read_lines(input string path, output string_q lines, output bit ok);
    int    fd;
    string chunk;
    string line;
    lines = {};
    ok = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return;
    line = "";
    while ($fgets(
        chunk, fd
    ) != 0) begin
      line = {line, chunk};
      if (chunk.len() > 0 && chunk[chunk.len()-1] == CHAR_NEWLINE) begin
        lines.push_back(line);
        line = "";
      end
    end
    if (line.len() != 0) lines.push_back(line);
    $fclose(fd);
    ok = 1;
  endtask

  function automatic bit is_space(byte ch);
    return ch == CHAR_SPACE || ch == CHAR_TAB || ch == CHAR_NEWLINE || ch == CHAR_RETURN;
  endfunction

  // Split a line at white space
  function automatic string_q split(input string line);
    string_q tokens;
    int      first;
    first = -1;
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || is_space(line[i])) begin
        if (first >= 0) tokens.push_back(line.substr(first, i - 1));
        first = -1;
      end else if (first < 0) begin
        first = i;
      end
    end
    return tokens;
  endfunction

  // Blank lines and comments carry no command
  function automatic bit is_blank(input string line);
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == "#") return 1;
      if (!is_space(line[i])) return 0;
    end
    return 1;
  endfunction

  function automatic bit parse_dec(input string text, output longint value);
    value = 0;
    if (text.len() == 0 || text.len() > 18) return 0;
    for (int i = 0; i < text.len(); i++) begin
      if (int'(text[i]) < CODE_ZERO || int'(text[i]) > CODE_NINE) return 0;
      value = value * 10 + longint'(int'(text[i])) - longint'(CODE_ZERO);
    end
    return 1;
  endfunction

  // Hex digit value, DIGIT_DONT_CARE for x, -1 for anything else
  function automatic int hex_digit(input byte ch);
    int code;
    code = int'(ch);
    if (code >= CODE_ZERO && code <= CODE_NINE) return code - CODE_ZERO;
    if (code >= CODE_LOWER_A && code <= CODE_LOWER_F) return code - CODE_LOWER_A + 10;
    if (code >= CODE_UPPER_A && code <= CODE_UPPER_F) return code - CODE_UPPER_A + 10;
    if (code == CODE_LOWER_X || code == CODE_UPPER_X) return DIGIT_DONT_CARE;
    return -1;
  endfunction

  // Parse a hex field of exactly the given digit count, with care bits clear on x digits
  function automatic bit parse_hex(input string text, input int digits, output logic [127:0] value,
                                   output logic [127:0] care);
    int nibble;
    value = '0;
    care  = '0;
    if (text.len() != digits || digits > HEX_MAX_DIGITS) return 0;
    for (int i = 0; i < text.len(); i++) begin
      nibble = hex_digit(text[i]);
      if (nibble < 0) return 0;
      value = value << 4;
      care  = care << 4;
      if (nibble != DIGIT_DONT_CARE) begin
        value[3:0] = nibble[3:0];
        care[3:0]  = 4'hF;
      end
    end
    return 1;
  endfunction

  // Parse a hex number of 1 to 16 digits with no x
  function automatic bit parse_number(input string text, output longint unsigned value);
    logic [127:0] wide;
    logic [127:0] care;
    value = 0;
    if (text.len() == 0 || text.len() > 16) return 0;
    if (!parse_hex(text, text.len(), wide, care)) return 0;
    if (care != {128{1'b1}} >> (128 - 4 * text.len())) return 0;
    value = wide[63:0];
    return 1;
  endfunction

  // Parse the timing field of an X line: one word per link, link 0 first, bit r for eta row r
  function automatic bit parse_timing(input string text,
                                      output logic [NUM_LINKS-1:0][NUM_ROWS-1:0] timing);
    logic [127:0] value;
    logic [127:0] care;
    timing = '0;
    if (text.len() != NUM_LINKS * TIMING_WORD_DIGITS) return 0;
    for (int link = 0; link < NUM_LINKS; link++) begin
      if (!parse_hex(text.substr(link * TIMING_WORD_DIGITS, (link + 1) * TIMING_WORD_DIGITS - 1),
                     TIMING_WORD_DIGITS, value, care))
        return 0;
      if (care[NUM_ROWS-1:0] != '1) return 0;
      timing[link] = value[NUM_ROWS-1:0];
    end
    return 1;
  endfunction

  function automatic string hex128(input logic [127:0] value);
    return $sformatf("%032h", value);
  endfunction

endpackage
