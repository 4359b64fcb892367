// =============================================================================
// tnl_litmus.svh : litmus file reader and outcome table
// =============================================================================

// Fence sets, also used by the checker self-test
localparam logic [3:0] SET_R  = 4'b0010;
localparam logic [3:0] SET_W  = 4'b0001;
localparam logic [3:0] SET_RW = 4'b0011;

class tnl_litmus_op;
  int unsigned hart;
  uop_type_e   kind;
  int unsigned location;
  int unsigned value;
  int          slot = -1;
  amo_op_e     amo_op = AMO_SWAP;
  bit          aq;
  bit          rl;
  bit          tso;
  logic [3:0]  pred;
  logic [3:0]  succ;
  int unsigned source_line;
endclass

// A forbidden or relaxed outcome: some observed names with their values
class tnl_litmus_pattern;
  bit          forbidden;
  string       text;
  string       value[string];
  int unsigned seen;
endclass

// One instance of the test: its addresses, its data and what it showed
class tnl_litmus_run;
  logic [PA_BITS-1:0] location[$];
  logic [31:0]        operand[int unsigned];
  logic [31:0]        written[int unsigned][int unsigned];
  bit                 has_written[int unsigned][int unsigned];
  string              value[string];
  string              outcome;
  string              setup;
endclass

class tnl_litmus_test;

  string               name;
  string               path;
  string               error;
  string               location_name[$];
  int unsigned         location_index[string];
  int unsigned         register_step[string];
  tnl_litmus_op        steps[$];
  string               observed[$];
  tnl_litmus_pattern   patterns[$];
  int unsigned         slots;
  int unsigned         counts[string];
  int unsigned         iterations;

  // ===========================================================================
  // Reading the file
  // ===========================================================================
  function new(string path);
    int unsigned first = 0;
    int unsigned last;
    this.path = path;
    foreach (path[i]) if (path[i] == "/") first = i + 1;
    last = path.len();
    if (last > first + 7 && path.substr(last - 7, last - 1) == ".litmus") last -= 7;
    name = path.substr(first, last - 1);
  endfunction

  static function void split(string text, output string words[$]);
    string word = "";
    words.delete();
    foreach (text[i]) begin
      byte character = text[i];
      if (character == "#") break;
      if (character inside {" ", "\t", "\n", "\r"}) begin
        if (word != "") words.push_back(word);
        word = "";
      end else word = {word, string'(character)};
    end
    if (word != "") words.push_back(word);
  endfunction

  static function bit to_number(string word, output int unsigned value);
    value = 0;
    if (word.len() == 0) return 1'b0;
    foreach (word[i]) if (!(word[i] inside {["0" : "9"]})) return 1'b0;
    return $sscanf(word, "%d", value) == 1;
  endfunction

  // Letters i, o, r and w, as in the assembler
  static function bit to_set(string word, output logic [3:0] set);
    set = '0;
    foreach (word[i]) begin
      case (word[i])
        "i":     set[3] = 1'b1;
        "o":     set[2] = 1'b1;
        "r":     set[1] = 1'b1;
        "w":     set[0] = 1'b1;
        default: return 1'b0;
      endcase
    end
    return set != '0;
  endfunction

  static function bit to_amo(string base, output amo_op_e op);
    op = AMO_SWAP;
    case (base)
      "amoswap": op = AMO_SWAP;
      "amoadd":  op = AMO_ADD;
      "amoxor":  op = AMO_XOR;
      "amoand":  op = AMO_AND;
      "amoor":   op = AMO_OR;
      "amomin":  op = AMO_MIN;
      "amomax":  op = AMO_MAX;
      "amominu": op = AMO_MINU;
      "amomaxu": op = AMO_MAXU;
      default:   return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function void fail(int unsigned line, string text);
    if (error == "") error = $sformatf("%s line %0d: %s", path, line, text);
  endfunction

  function bit known_location(int unsigned line, string word, output int unsigned index);
    index = 0;
    if (!location_index.exists(word)) begin
      fail(line, $sformatf("'%s' is not a location", word));
      return 1'b0;
    end
    index = location_index[word];
    return 1'b1;
  endfunction

  // Loads, LR, SC and AMOs always take a result slot, because the table needs
  // the old value of an AMO and the status of an SC even when no register is named
  function void take_register(int unsigned line, string word, tnl_litmus_op op);
    op.slot = slots++;
    if (word == "x0") return;
    if (register_step.exists(word) || location_index.exists(word)) begin
      fail(line, $sformatf("register '%s' is named twice", word));
      return;
    end
    register_step[word] = steps.size();
  endfunction

  function void store_value(int unsigned line, string word, tnl_litmus_op op);
    if (!to_number(word, op.value) || op.value == 0) begin
      fail(line, $sformatf("'%s' is not a stored value of 1 or more", word));
      return;
    end
    foreach (steps[i]) begin
      if (steps[i].kind inside {UOP_STORE, UOP_AMO, UOP_SC} && steps[i].location == op.location && steps[i].value == op.value) begin
        fail(line, $sformatf("value %0d is stored to %s twice", op.value, location_name[op.location]));
      end
    end
  endfunction

  function void parse_op(int unsigned line, int hart, string words[$]);
    tnl_litmus_op op = new();
    string        parts[$];
    string        base;
    int unsigned  start = 0;
    op.hart        = hart;
    op.source_line = line;
    if (hart < 0) begin
      fail(line, "an op comes before the first hart line");
      return;
    end

    // Mnemonic and suffixes
    foreach (words[0][i]) begin
      if (words[0][i] == ".") begin
        parts.push_back(words[0].substr(start, i - 1));
        start = i + 1;
      end
    end
    parts.push_back(words[0].substr(start, words[0].len() - 1));
    base = parts.pop_front();
    foreach (parts[i]) begin
      case (parts[i])
        "aq":    op.aq = 1'b1;
        "rl":    op.rl = 1'b1;
        "aqrl":  {op.aq, op.rl} = 2'b11;
        "w":     ;
        "tso":   op.tso = 1'b1;
        default: fail(line, $sformatf("unknown suffix '.%s' on %s", parts[i], base));
      endcase
    end
    if (op.tso && base != "fence") fail(line, ".tso is a fence suffix");
    if ((op.aq || op.rl) && !(base inside {"lr", "sc"} || base.substr(0, 2) == "amo")) fail(line, $sformatf("%s takes no aq or rl", base));

    // Operands
    case (base)
      "lw", "lr": begin
        op.kind = (base == "lw") ? UOP_LOAD : UOP_LR;
        if (words.size() != 3) fail(line, $sformatf("%s takes a register and a location", base));
        else if (known_location(line, words[2], op.location)) take_register(line, words[1], op);
      end
      "sw": begin
        op.kind = UOP_STORE;
        if (words.size() != 3) fail(line, "sw takes a location and a value");
        else if (known_location(line, words[1], op.location)) store_value(line, words[2], op);
      end
      "fence": begin
        op.kind = UOP_FENCE;
        if (op.tso) begin
          op.pred = SET_RW;
          op.succ = SET_RW;
          if (words.size() != 1) fail(line, "fence.tso takes no sets");
        end else if (words.size() != 3 || !to_set(words[1], op.pred) || !to_set(words[2], op.succ)) begin
          fail(line, "fence takes a predecessor and a successor set of the letters iorw");
        end
      end
      default: begin
        if (base == "sc") op.kind = UOP_SC;
        else if (to_amo(base, op.amo_op)) op.kind = UOP_AMO;
        else begin
          fail(line, $sformatf("unknown op '%s'", base));
          return;
        end
        if (words.size() != 4) fail(line, $sformatf("%s takes a register, a location and a value", base));
        else if (known_location(line, words[2], op.location)) begin
          store_value(line, words[3], op);
          take_register(line, words[1], op);
        end
      end
    endcase
    steps.push_back(op);
  endfunction

  function void parse_pattern(int unsigned line, bit forbidden, string words[$]);
    tnl_litmus_pattern pattern = new();
    pattern.forbidden = forbidden;
    for (int i = 1; i < words.size(); i++) begin
      int          split_at = -1;
      string       key;
      int unsigned value;
      foreach (words[i][c]) if (words[i][c] == "=" && split_at < 0) split_at = c;
      if (split_at <= 0) begin
        fail(line, $sformatf("'%s' is not of the form name=value", words[i]));
        return;
      end
      key = words[i].substr(0, split_at - 1);
      if (!to_number(words[i].substr(split_at + 1, words[i].len() - 1), value)) fail(line, $sformatf("'%s' has no number", words[i]));
      if (!(key inside {observed})) fail(line, $sformatf("'%s' is not observed", key));
      if (pattern.value.exists(key)) fail(line, $sformatf("'%s' is given twice", key));
      pattern.value[key] = $sformatf("%0d", value);
    end
    if (pattern.value.size() == 0) fail(line, "an outcome names nothing");
    foreach (observed[i]) begin
      if (!pattern.value.exists(observed[i])) continue;
      pattern.text = {pattern.text, (pattern.text == "") ? "" : " ", observed[i], "=", pattern.value[observed[i]]};
    end
    patterns.push_back(pattern);
  endfunction

  function bit load(int unsigned max_harts);
    int    file;
    int    hart = -1;
    string text;
    int unsigned line = 0;
    file = $fopen(path, "r");
    if (file == 0) begin
      error = $sformatf("cannot open litmus file '%s'", path);
      return 1'b0;
    end
    while ($fgets(text, file) > 0 && error == "") begin
      string       words[$];
      int unsigned number;
      line++;
      split(text, words);
      if (words.size() == 0) continue;
      case (words[0])
        "locations": begin
          if (location_name.size() != 0 || steps.size() != 0) fail(line, "locations are given once, before the harts");
          for (int i = 1; i < words.size(); i++) begin
            if (location_index.exists(words[i])) fail(line, $sformatf("location '%s' is named twice", words[i]));
            location_index[words[i]] = location_name.size();
            location_name.push_back(words[i]);
          end
        end
        "hart": begin
          if (words.size() != 2 || !to_number(words[1], number) || number >= max_harts) begin
            fail(line, $sformatf("a hart line names one hart from 0 to %0d", max_harts - 1));
          end else hart = number;
        end
        "observe": begin
          if (observed.size() != 0) fail(line, "observe is given once");
          for (int i = 1; i < words.size(); i++) begin
            if (!register_step.exists(words[i]) && !location_index.exists(words[i])) fail(line, $sformatf("'%s' is neither a register nor a location", words[i]));
            if (words[i] inside {observed}) fail(line, $sformatf("'%s' is observed twice", words[i]));
            observed.push_back(words[i]);
          end
        end
        "forbidden", "relaxed": begin
          if (observed.size() == 0) fail(line, "outcomes come after the observe line");
          else parse_pattern(line, words[0] == "forbidden", words);
        end
        default: parse_op(line, hart, words);
      endcase
    end
    $fclose(file);

    if (error == "" && location_name.size() == 0) fail(line, "no locations");
    if (error == "" && steps.size() == 0) fail(line, "no ops");
    if (error == "" && observed.size() == 0) fail(line, "nothing observed");
    if (error == "" && patterns.size() == 0) fail(line, "no forbidden or relaxed outcome");
    return error == "";
  endfunction

  // ===========================================================================
  // Outcomes
  // ===========================================================================
  function bit fits(tnl_litmus_pattern pattern, string value[string]);
    foreach (pattern.value[key]) if (!value.exists(key) || value[key] != pattern.value[key]) return 1'b0;
    return 1'b1;
  endfunction

  // Forbidden wins over relaxed, and an unknown or ambiguous value over both
  function string classify(tnl_litmus_run run);
    string kind = "allowed";
    foreach (run.value[key]) if (run.value[key].len() == 0 || run.value[key][0] == "?" || run.value[key][0] == "{") return "unclassified";
    foreach (patterns[i]) begin
      if (!fits(patterns[i], run.value)) continue;
      if (patterns[i].forbidden) return "forbidden";
      kind = "relaxed";
    end
    return kind;
  endfunction

  function string outcome_of(tnl_litmus_run run);
    string text = "";
    foreach (observed[i]) text = {text, (i == 0) ? "" : " ", observed[i], "=", run.value[observed[i]]};
    return text;
  endfunction

  function string record(tnl_litmus_run run);
    string kind = classify(run);
    run.outcome = outcome_of(run);
    if (!counts.exists(run.outcome)) counts[run.outcome] = 0;
    counts[run.outcome]++;
    foreach (patterns[i]) if (fits(patterns[i], run.value)) patterns[i].seen++;
    iterations++;
    return kind;
  endfunction

  // Lines start with LITMUS so that dv/mp/litmus_table.py can gather them
  function int unsigned report();
    int unsigned bad = 0;
    $display("LITMUS | %s | iterations | %0d | %s", name, iterations, path);
    foreach (counts[outcome]) begin
      tnl_litmus_run probe = new();
      string         words[$];
      string         kind;
      split(outcome, words);
      foreach (words[i]) begin
        int split_at = -1;
        foreach (words[i][c]) if (words[i][c] == "=" && split_at < 0) split_at = c;
        probe.value[words[i].substr(0, split_at - 1)] = words[i].substr(split_at + 1, words[i].len() - 1);
      end
      kind = classify(probe);
      if (kind inside {"forbidden", "unclassified"}) bad += counts[outcome];
      $display("LITMUS | %s | outcome | %s | %0d | %s", name, outcome, counts[outcome], kind);
    end
    foreach (patterns[i]) begin
      string kind = "relaxed";
      if (patterns[i].forbidden) kind = "forbidden";
      $display("LITMUS | %s | %s | %s | %0d", name, kind, patterns[i].text, patterns[i].seen);
    end
    return bad;
  endfunction

endclass
