// Shared types and helpers of the top-level testbench
package cpr_tb_pkg;

  // Failure text handed from a BFM to the top
  localparam int unsigned ReasonChars = 120;
  typedef logic [8*ReasonChars-1:0] reason_t;

  // Demapper models
  typedef enum int unsigned {
    SinkAlways,
    SinkRandom,
    SinkWaitValid,
    SinkGapStall
  } sink_mode_e;

  // Our own generator keeps a seed reproducible in every simulator
  function automatic int unsigned next_random(inout int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned seed_state(int unsigned seed, int unsigned stream);
    int unsigned state;
    state = seed * 32'h9e37_79b9 ^ stream * 32'h85eb_ca6b ^ 32'h2545_f491;
    if (state == 0) state = 32'h1;
    for (int i = 0; i < 8; i++) void'(next_random(state));
    return state;
  endfunction

  // Line without its end of line and trailing blanks
  function automatic string strip(string text);
    int last;
    last = text.len() - 1;
    while (last >= 0 && (text[last] == "\n" || text[last] == "\r" || text[last] == " " ||
                         text[last] == "\t")) begin
      last--;
    end
    return text.substr(0, last);
  endfunction

  function automatic int unsigned count_words(string text);
    int unsigned words;
    bit in_word;
    words   = 0;
    in_word = 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] == " " || text[i] == "\t") in_word = 1'b0;
      else if (!in_word) begin
        in_word = 1'b1;
        words++;
      end
    end
    return words;
  endfunction

  function automatic bit is_lower_hex(string text);
    if (text.len() == 0) return 1'b0;
    for (int i = 0; i < text.len(); i++) begin
      if (!((text[i] >= "0" && text[i] <= "9") || (text[i] >= "a" && text[i] <= "f"))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic string basename(string path);
    int last;
    int first;
    last = path.len() - 1;
    while (last > 0 && path[last] == "/") last--;
    first = last;
    while (first > 0 && path[first-1] != "/") first--;
    return path.substr(first, last);
  endfunction

  function automatic reason_t to_reason(string text);
    reason_t reason;
    $sformat(reason, "%s", text);
    return reason;
  endfunction

endpackage
