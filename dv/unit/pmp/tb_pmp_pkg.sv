// Reference model, coverage and random numbers of the PMP testbench
package tb_pmp_pkg;
  import ams_pkg::*;

  localparam int unsigned CfgRead = 0;
  localparam int unsigned CfgWrite = 1;
  localparam int unsigned CfgExec = 2;
  localparam int unsigned CfgModeLsb = 3;
  localparam int unsigned CfgLock = 7;

  localparam logic [1:0] ModeOff = 2'd0;
  localparam logic [1:0] ModeTor = 2'd1;
  localparam logic [1:0] ModeNa4 = 2'd2;
  localparam logic [1:0] ModeNapot = 2'd3;

  // NAPOT sizes 2^(ones+3) bytes for ones = 0 to 32
  localparam int unsigned NapotSizes = 33;
  localparam longint unsigned SpaceBytes = 64'h1_0000_0000;

  typedef enum int {
    ACCESS_FETCH = 0,
    ACCESS_LOAD  = 1,
    ACCESS_STORE = 2
  } access_e;

  // Model verdict with what the coverage needs
  typedef struct {
    bit allow;
    int winner;
    int match_count;
    bit partial;
    bit first_word;
    bit last_word;
  } verdict_t;

  // Random numbers (xorshift), the same sequence in every simulator
  class pmp_random;
    longint unsigned state;

    function new(int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ (longint'(seed) << 17) ^ longint'(seed);
      for (int n = 0; n < 8; n++) void'(next());
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 7);
      state = state ^ (state << 17);
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      return next() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  function automatic int napot_ones(logic [31:0] value);
    int ones = 0;
    while (ones < 32 && value[ones]) ones++;
    return ones;
  endfunction

  // Byte-level model of the PMP rules
  class pmp_reference #(
      int unsigned ENTRIES = 16
  );
    logic [ENTRIES-1:0][ 7:0] cfg;
    logic [ENTRIES-1:0][31:0] addr;

    function logic [1:0] mode(int i);
      return cfg[i][CfgModeLsb+:2];
    endfunction

    // Byte range [base, top) of an entry, in a space wide enough for the 34
    // bits of pmpaddr; empty for OFF and for TOR with base >= top
    function bit region(int i, output longint unsigned base, output longint unsigned top);
      longint unsigned size;
      base = 0;
      top  = 0;
      case (mode(
          i
      ))
        ModeTor: begin
          base = (i == 0) ? 0 : longint'(addr[i-1]) << 2;
          top  = longint'(addr[i]) << 2;
        end
        ModeNa4: begin
          base = longint'(addr[i]) << 2;
          top  = base + 4;
        end
        ModeNapot: begin
          size = 64'd1 << (napot_ones(addr[i]) + 3);
          base = (longint'(addr[i]) << 2) & ~(size - 1);
          top  = base + size;
        end
        default: ;
      endcase
      return base < top;
    endfunction

    function bit grants(int i, access_e access);
      case (access)
        ACCESS_FETCH: return cfg[i][CfgExec];
        ACCESS_LOAD:  return cfg[i][CfgRead];
        default:      return cfg[i][CfgWrite];
      endcase
    endfunction

    function verdict_t decide(priv_e priv, logic [31:0] address, int unsigned size,
                              access_e access);
      verdict_t        verdict;
      longint unsigned first;
      longint unsigned base;
      longint unsigned top;
      int unsigned     bytes;
      int unsigned     covered;

      bytes               = 1 << size;
      first               = longint'(address);
      verdict.allow       = priv == PRIV_M;
      verdict.winner      = -1;
      verdict.match_count = 0;
      verdict.partial     = 1'b0;
      verdict.first_word  = 1'b0;
      verdict.last_word   = 1'b0;

      for (int i = 0; i < ENTRIES; i++) begin
        if (!region(i, base, top)) continue;
        covered = 0;
        for (int unsigned b = 0; b < bytes; b++) begin
          if (first + longint'(b) >= base && first + longint'(b) < top) covered++;
        end
        if (covered == 0) continue;
        verdict.match_count++;
        if (verdict.winner >= 0) continue;

        verdict.winner     = i;
        verdict.first_word = (first >> 2) == (base >> 2);
        verdict.last_word  = (first >> 2) == ((top - 1) >> 2);
        if (covered != bytes) begin
          verdict.partial = 1'b1;
          verdict.allow   = 1'b0;
        end else if (grants(i, access)) begin
          verdict.allow = 1'b1;
        end else begin
          verdict.allow = priv == PRIV_M && !cfg[i][CfgLock];
        end
      end
      return verdict;
    endfunction
  endclass

  // Counts of the situations the test must reach
  class pmp_coverage #(
      int unsigned ENTRIES = 16
  );
    int unsigned outcome             [         2] [3][2];  // privilege M, access, allowed
    int unsigned mode_win            [         4];
    int unsigned napot_win           [NapotSizes];
    int unsigned index_win           [   ENTRIES];
    int unsigned sizes               [         3];
    int unsigned overlap;
    int unsigned first_word;
    int unsigned last_word;
    int unsigned past_top;
    int unsigned tor_empty_gap;
    int unsigned m_locked_deny;
    int unsigned m_unlocked_override;
    int unsigned u_no_match;
    int unsigned partial;

    function void sample (pmp_reference#(ENTRIES) reference, verdict_t verdict, priv_e priv,
                          logic [31:0] address, int unsigned size, access_e access);
      longint unsigned       word;
      longint unsigned       base;
      longint unsigned       top;
      logic            [1:0] mode;
      int                    winner;

      winner = verdict.winner;
      outcome[priv==PRIV_M][access][verdict.allow]++;
      sizes[size]++;
      if (verdict.partial) partial++;
      if (winner < 0) begin
        if (priv != PRIV_M) u_no_match++;
      end else begin
        mode = reference.mode(winner);
        mode_win[mode]++;
        index_win[winner]++;
        if (mode == ModeNapot) napot_win[napot_ones(reference.addr[winner])]++;
        if (verdict.match_count > 1) overlap++;
        if (verdict.first_word) first_word++;
        if (verdict.last_word) last_word++;
        if (priv == PRIV_M && !verdict.allow) m_locked_deny++;
        if (priv == PRIV_M && verdict.allow && !reference.grants(winner, access))
          m_unlocked_override++;
      end

      word = longint'(address) >> 2;
      for (int i = 0; i < ENTRIES; i++) begin
        if (reference.mode(i) == ModeOff) continue;
        if (reference.region(i, base, top)) begin
          if (word == top >> 2) past_top++;
        end else if (reference.mode(i) == ModeTor && i > 0) begin
          if (word < longint'(reference.addr[i-1]) && word >= longint'(reference.addr[i]))
            tor_empty_gap++;
        end
      end
    endfunction

    function int unsigned goal(string name, int unsigned hits);
      $display("  %8d  %s", hits, name);
      if (hits == 0) begin
        $display("  goal missed: %s", name);
        return 1;
      end
      return 0;
    endfunction

    // Prints every count and returns the number of goals missed
    function int unsigned report();
      int unsigned missed;
      access_e     access;
      missed = 0;
      $display("coverage:");
      for (int m = 0; m < 2; m++) begin
        for (int a = 0; a < 3; a++) begin
          for (int allowed = 0; allowed < 2; allowed++) begin
            access = access_e'(a);
            missed += goal(
                $sformatf(
                    "%s %s %s",
                    m == 1 ? "M" : "U",
                    access.name(),
                    allowed == 1 ? "allowed" : "refused"
                ),
                outcome[m][a][allowed]
            );
          end
        end
      end
      missed += goal("TOR entry decides", mode_win[ModeTor]);
      missed += goal("NA4 entry decides", mode_win[ModeNa4]);
      missed += goal("NAPOT entry decides", mode_win[ModeNapot]);
      for (int ones = 0; ones < NapotSizes; ones++) begin
        missed += goal($sformatf("NAPOT of 2^%0d bytes decides", ones + 3), napot_win[ones]);
      end
      for (int i = 0; i < ENTRIES; i++) begin
        missed += goal($sformatf("entry %0d decides", i), index_win[i]);
      end
      missed += goal("several entries match", overlap);
      missed += goal("first word of the deciding region", first_word);
      missed += goal("last word of the deciding region", last_word);
      missed += goal("first word past a region", past_top);
      missed += goal("inside the gap of an empty TOR entry", tor_empty_gap);
      missed += goal("M refused by a locked entry", m_locked_deny);
      missed += goal("M allowed past an unlocked entry", m_unlocked_override);
      missed += goal("U refused with no match", u_no_match);
      for (int size = 0; size < 3; size++) begin
        missed += goal($sformatf("access of %0d bytes", 1 << size), sizes[size]);
      end
      // Grain and alignment leave no access across a region boundary
      $display("  %8d  %s", partial, "partial matches (none can occur)");
      return missed;
    endfunction
  endclass

endpackage
