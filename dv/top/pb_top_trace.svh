// Fetch-line traces

class pb_top_trace;
  int functions;
  int lines_max;
  pb_line_addr_t base[$];
  int length[$];
  int callee[$][$];
  bit hammock[$][$];

  // Lay out functions so that they share L1-I sets and miss against each other
  function new(pb_line_addr_t code_base, int functions, int lines_max, int spacing);
    this.functions = functions;
    this.lines_max = lines_max;
    for (int f = 0; f < functions; f++) begin
      int calls[$];
      bit skips[$];
      base.push_back(pb_top_addr(code_base, f * spacing) + pb_line_addr_t'($urandom_range(3)));
      length.push_back($urandom_range(lines_max, 2));
      for (int line = 0; line < length[f]; line++) begin
        // Calls go to later functions only, so the graph has no cycle
        calls.push_back((f + 1 < functions && $urandom_range(3) == 0) ? $urandom_range(
                        functions - 1, f + 1) : -1);
        skips.push_back(line + 2 < length[f] && $urandom_range(3) == 0);
      end
      callee.push_back(calls);
      hammock.push_back(skips);
    end
  endfunction

  // Walk one function, taking each hammock branch at random
  function automatic void walk(int f, int depth, ref pb_line_addr_t trace[$], input int limit);
    for (int line = 0; line < length[f] && trace.size() < limit; line++) begin
      trace.push_back(pb_top_addr(base[f], line));
      if (callee[f][line] >= 0 && depth < 4) walk(callee[f][line], depth + 1, trace, limit);
      if (hammock[f][line] && $urandom_range(1) != 0) line++;
    end
  endfunction

  // A main loop that calls the roots in a fixed order, so the miss streams recur
  function automatic void make_program(int roots, int accesses, ref pb_line_addr_t trace[$]);
    int order[$];
    for (int i = 0; i < roots; i++) order.push_back($urandom_range(functions - 1));
    trace.delete();
    while (trace.size() < accesses) begin
      foreach (order[i]) walk(order[i], 0, trace, accesses);
    end
  endfunction

  // Every line the functions occupy
  function void lines(ref pb_line_addr_t all[$]);
    all.delete();
    foreach (base[f]) begin
      for (int line = 0; line < length[f]; line++) all.push_back(pb_top_addr(base[f], line));
    end
  endfunction
endclass

// Read a trace file: a hexadecimal line address a line, with an optional count of the
// consecutive lines that follow it, and # for comments
function automatic bit pb_top_read_trace(string path, ref pb_line_addr_t trace[$]);
  int file;
  string text;
  trace.delete();
  file = $fopen(path, "r");
  if (file == 0) return 0;
  while (!$feof(
      file
  )) begin
    pb_line_addr_t addr;
    int count;
    text = "";
    if ($fgets(text, file) == 0) break;
    if (text.len() == 0 || text.getc(0) == "#" || text.getc(0) == "\n") continue;
    // Read the address alone first, because Verilator counts a missing count as no match
    count = 1;
    if ($sscanf(text, "%h", addr) != 1) begin
      $display("ERROR [trace] %s: cannot read the line '%s'", path, text);
      $fclose(file);
      return 0;
    end
    void'($sscanf(text, "%h %d", addr, count));
    if (count < 1) count = 1;
    for (int i = 0; i < count; i++) trace.push_back(pb_top_addr(addr, i));
  end
  $fclose(file);
  return 1;
endfunction
