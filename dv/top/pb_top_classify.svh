// Miss classes by grammar

class pb_top_classify;
  typedef enum {
    CLASS_NON_REPETITIVE,
    CLASS_NEW,
    CLASS_HEAD,
    CLASS_OPPORTUNITY
  } class_e;

  localparam int CLASSES = 4;
  localparam int RULE_KEY = 1 << 30;

  // Symbols of every rule body in doubly linked rings, each ring closed by its rule's guard
  int sym_value[$];
  int sym_rule[$];
  int sym_prev[$];
  int sym_next[$];
  bit sym_guard[$];

  // Rules, rule 0 being the start rule
  int rule_guard[$];
  int rule_uses[$];

  // Digrams of the grammar, keyed by the keys of their two symbols
  int digram[longint];

  // Terminal number of each line address
  int terminal[pb_line_addr_t];

  // Results, with the length in misses of each stream that repeats an earlier one
  class_e classes[$];
  int counts[CLASSES];
  int repeat_lengths[$];

  function new();
    clear();
  endfunction

  function void clear();
    sym_value.delete();
    sym_rule.delete();
    sym_prev.delete();
    sym_next.delete();
    sym_guard.delete();
    rule_guard.delete();
    rule_uses.delete();
    digram.delete();
    terminal.delete();
    classes.delete();
    repeat_lengths.delete();
    foreach (counts[i]) counts[i] = 0;
    void'(new_rule());
  endfunction

  static function string class_name(class_e kind);
    case (kind)
      CLASS_NON_REPETITIVE: return "non-repetitive";
      CLASS_NEW: return "new";
      CLASS_HEAD: return "head";
      default: return "opportunity";
    endcase
  endfunction

  // Storage of symbols and rules
  function int new_symbol(int value, int rule, bit guard);
    sym_value.push_back(value);
    sym_rule.push_back(rule);
    sym_prev.push_back(-1);
    sym_next.push_back(-1);
    sym_guard.push_back(guard);
    return sym_value.size() - 1;
  endfunction

  function int new_rule();
    int rule;
    int guard;
    rule = rule_guard.size();
    guard = new_symbol(-1, rule, 1'b1);
    sym_prev[guard] = guard;
    sym_next[guard] = guard;
    rule_guard.push_back(guard);
    rule_uses.push_back(0);
    return rule;
  endfunction

  function int first_of(int rule);
    return sym_next[rule_guard[rule]];
  endfunction

  function int last_of(int rule);
    return sym_prev[rule_guard[rule]];
  endfunction

  function int key_of(int symbol);
    return sym_rule[symbol] >= 0 ? RULE_KEY + sym_rule[symbol] : sym_value[symbol];
  endfunction

  function longint digram_key(int symbol);
    return {32'(key_of(symbol)), 32'(key_of(sym_next[symbol]))};
  endfunction

  function bit is_digram(int symbol);
    return symbol >= 0 && !sym_guard[symbol] && !sym_guard[sym_next[symbol]];
  endfunction

  function void forget_digram(int symbol);
    longint key;
    if (!is_digram(symbol)) return;
    key = digram_key(symbol);
    if (digram.exists(key) && digram[key] == symbol) digram.delete(key);
  endfunction

  // The middle one of three equal symbols, whose digram the overlap rule did not index
  function bit in_triple(int symbol);
    int prior;
    int later;
    prior = sym_prev[symbol];
    later = sym_next[symbol];
    if (prior < 0 || later < 0 || sym_guard[symbol] || sym_guard[prior] || sym_guard[later])
      return 0;
    return key_of(symbol) == key_of(prior) && key_of(symbol) == key_of(later);
  endfunction

  // Link two symbols, forgetting the digram that the left one started
  function void link(int left, int right);
    if (sym_next[left] >= 0) begin
      forget_digram(left);
      if (in_triple(right)) digram[digram_key(right)] = right;
      if (in_triple(left)) digram[digram_key(sym_prev[left])] = sym_prev[left];
    end
    sym_next[left]  = right;
    sym_prev[right] = left;
  endfunction

  function void insert_after(int symbol, int added);
    link(added, sym_next[symbol]);
    link(symbol, added);
  endfunction

  function void remove(int symbol);
    link(sym_prev[symbol], sym_next[symbol]);
    if (sym_guard[symbol]) return;
    forget_digram(symbol);
    if (sym_rule[symbol] >= 0) rule_uses[sym_rule[symbol]]--;
  endfunction

  function int copy_of(int symbol);
    if (sym_rule[symbol] >= 0) begin
      rule_uses[sym_rule[symbol]]++;
      return new_symbol(-1, sym_rule[symbol], 1'b0);
    end
    return new_symbol(sym_value[symbol], -1, 1'b0);
  endfunction

  // Index the digram at a symbol, or replace it when it occurred before without overlap
  function bit check(int symbol);
    longint key;
    int found;
    if (!is_digram(symbol)) return 0;
    key = digram_key(symbol);
    if (!digram.exists(key)) begin
      digram[key] = symbol;
      return 0;
    end
    found = digram[key];
    if (found != symbol && sym_next[found] != symbol) match(symbol, found);
    return 1;
  endfunction

  function void substitute(int symbol, int rule);
    int prior;
    int added;
    prior = sym_prev[symbol];
    remove(sym_next[prior]);
    remove(sym_next[prior]);
    rule_uses[rule]++;
    added = new_symbol(-1, rule, 1'b0);
    insert_after(prior, added);
    if (!check(prior)) void'(check(sym_next[prior]));
  endfunction

  function void match(int symbol, int found);
    int rule;
    int first;
    if (sym_guard[sym_prev[found]] && sym_guard[sym_next[sym_next[found]]]) begin
      // The earlier digram is a whole rule already
      rule = sym_rule[sym_prev[found]];
      substitute(symbol, rule);
    end else begin
      rule = new_rule();
      insert_after(last_of(rule), copy_of(symbol));
      insert_after(last_of(rule), copy_of(sym_next[symbol]));
      substitute(found, rule);
      substitute(symbol, rule);
      digram[digram_key(first_of(rule))] = first_of(rule);
    end

    // Put a rule used only once back in its place
    first = first_of(rule);
    if (sym_rule[first] >= 0 && rule_uses[sym_rule[first]] == 1) expand(first);
  endfunction

  function void expand(int symbol);
    int left;
    int right;
    int first;
    int last;
    longint key;
    left  = sym_prev[symbol];
    right = sym_next[symbol];
    first = first_of(sym_rule[symbol]);
    last  = last_of(sym_rule[symbol]);
    if (!sym_guard[right]) begin
      key = digram_key(symbol);
      if (digram.exists(key) && digram[key] == symbol) digram.delete(key);
    end
    link(left, right);
    link(left, first);
    link(last, right);
    if (!sym_guard[right]) digram[digram_key(last)] = last;
  endfunction

  // Add one miss at the end of the start rule
  function void append(pb_line_addr_t addr);
    int added;
    if (!terminal.exists(addr)) terminal[addr] = terminal.size();
    added = new_symbol(terminal[addr], -1, 1'b0);
    insert_after(last_of(0), added);
    void'(check(sym_prev[last_of(0)]));
  endfunction

  // Misses a rule stands for
  function int rule_length(int rule, ref int lengths[int]);
    int total;
    if (lengths.exists(rule)) return lengths[rule];
    total = 0;
    for (int symbol = first_of(rule); !sym_guard[symbol]; symbol = sym_next[symbol]) begin
      total += sym_rule[symbol] >= 0 ? rule_length(sym_rule[symbol], lengths) : 1;
    end
    lengths[rule] = total;
    return total;
  endfunction

  function void add_class(class_e kind, int count);
    repeat (count) classes.push_back(kind);
    counts[kind] += count;
  endfunction

  // A later use of a rule: head, then opportunities
  function void add_repeat(int rule, ref int lengths[int]);
    repeat_lengths.push_back(rule_length(rule, lengths));
    add_class(CLASS_HEAD, 1);
    add_class(CLASS_OPPORTUNITY, rule_length(rule, lengths) - 1);
  endfunction

  // Median length of the streams that repeat an earlier one
  function int median_repeat();
    int sorted[$];
    if (repeat_lengths.size() == 0) return 0;
    sorted = repeat_lengths;
    sorted.sort();
    return sorted[sorted.size()/2];
  endfunction

  function void add_first_use(int rule, ref bit seen[int], ref int lengths[int]);
    seen[rule] = 1;
    for (int symbol = first_of(rule); !sym_guard[symbol]; symbol = sym_next[symbol]) begin
      if (sym_rule[symbol] < 0) add_class(CLASS_NEW, 1);
      else if (seen.exists(sym_rule[symbol])) add_repeat(sym_rule[symbol], lengths);
      else add_first_use(sym_rule[symbol], seen, lengths);
    end
  endfunction

  // Class a whole miss sequence as "Temporal Instruction Fetch Streaming" does in sections 4.1
  // and 4.2, and return 0 if the grammar does not cover it. Each rule of the grammar is a miss
  // stream that recurs. Terminals left in the start rule never repeat with a neighbour and are
  // non-repetitive. The first use of a rule is new, and each later use is a head followed by
  // opportunities. A rule met for the first time can hold rules met before, which are classed
  // as repeats inside it.
  function bit run(pb_line_addr_t misses[$]);
    bit seen[int];
    int lengths[int];
    clear();
    foreach (misses[i]) append(misses[i]);
    for (int symbol = first_of(0); !sym_guard[symbol]; symbol = sym_next[symbol]) begin
      if (sym_rule[symbol] < 0) add_class(CLASS_NON_REPETITIVE, 1);
      else if (seen.exists(sym_rule[symbol])) add_repeat(sym_rule[symbol], lengths);
      else add_first_use(sym_rule[symbol], seen, lengths);
    end
    return classes.size() == misses.size();
  endfunction

  // Rules used by the start rule and below, for the report
  function int rules_used();
    int used;
    used = 0;
    for (int rule = 1; rule < rule_uses.size(); rule++) used += rule_uses[rule] > 0;
    return used;
  endfunction

  // Check two sequences worked by hand, which dv/cases/classify.py checks too. The sequence
  //   a b c d e f a b c d g a b c d
  // gives S -> A e f A g A with A -> a b c d, so the classes are
  //   new x4, non-repetitive x2, head, opportunity x3, non-repetitive, head, opportunity x3.
  // The sequence
  //   x y q x y z r x y z
  // gives S -> B q C r C with B -> x y and C -> B z, so the classes are
  //   new new non-repetitive head opportunity new non-repetitive head opportunity opportunity.
  // Returns an empty string when both agree.
  function string self_check();
    string sequences[2];
    string expected [2];
    sequences[0] = "abcdefabcdgabcd";
    expected[0]  = "NNNNXXHOOOXHOOO";
    sequences[1] = "xyqxyzrxyz";
    expected[1]  = "NNXHONXHOO";
    foreach (sequences[s]) begin
      pb_line_addr_t misses[$];
      string got;
      for (int i = 0; i < sequences[s].len(); i++)
      misses.push_back(pb_line_addr_t'(sequences[s][i]));
      if (!run(misses)) return $sformatf("'%s' is not covered by its grammar", sequences[s]);
      got = "";
      foreach (classes[i]) begin
        case (classes[i])
          CLASS_NON_REPETITIVE: got = {got, "X"};
          CLASS_NEW: got = {got, "N"};
          CLASS_HEAD: got = {got, "H"};
          default: got = {got, "O"};
        endcase
      end
      if (got != expected[s])
        return $sformatf("'%s' classed %s, worked by hand as %s", sequences[s], got, expected[s]);
    end
    return "";
  endfunction
endclass
