// PMP unit test
// Every access is compared with the byte-level model of the PMP rules in
// tb_pmp_pkg, over directed entry sets and random ones built around a few
// shared addresses so that regions overlap and accesses land on their edges.
module tb_pmp;
  import ams_pkg::*;
  import tb_pmp_pkg::*;

  parameter int unsigned ENTRIES = 16;

  localparam int unsigned MaxReports = 10;

  logic  [ENTRIES-1:0][ 7:0] cfg;
  logic  [ENTRIES-1:0][31:0] pmp_addr;
  priv_e                     priv;
  logic  [       31:0]       check_addr;
  logic  [        1:0]       check_size;
  logic                      check_exec;
  logic                      check_read;
  logic                      check_write;
  logic                      allow;

  ams_pmp #(
      .ENTRIES(ENTRIES)
  ) u_pmp (
      .cfg_i        (cfg),
      .addr_i       (pmp_addr),
      .priv_i       (priv),
      .check_addr_i (check_addr),
      .check_size_i (check_size),
      .check_exec_i (check_exec),
      .check_read_i (check_read),
      .check_write_i(check_write),
      .allow_o      (allow)
  );

  pmp_random rng;
  pmp_reference #(ENTRIES) reference;
  pmp_coverage #(ENTRIES) coverage;
  int unsigned checks;
  int unsigned errors;

  function automatic int unsigned random32();
    return rng.next();
  endfunction

  function automatic int unsigned random_below(int unsigned limit);
    return rng.below(limit);
  endfunction

  function automatic logic chance(int unsigned percent);
    return rng.chance(percent);
  endfunction

  // The model sees the entries as driven
  function automatic logic entry_region(int i, output longint unsigned base,
                                        output longint unsigned top);
    reference.cfg  = cfg;
    reference.addr = pmp_addr;
    return reference.region(i, base, top);
  endfunction

  // One access against the model
  task automatic check_access(priv_e access_priv, logic [31:0] address, int unsigned size,
                              access_e access);
    verdict_t verdict;

    priv        = access_priv;
    check_addr  = address;
    check_size  = 2'(size);
    check_exec  = access == ACCESS_FETCH;
    check_read  = access == ACCESS_LOAD;
    check_write = access == ACCESS_STORE;
    #1;

    reference.cfg  = cfg;
    reference.addr = pmp_addr;
    verdict        = reference.decide(access_priv, address, size, access);
    checks++;
    if (allow !== verdict.allow) begin
      errors++;
      if (errors <= MaxReports) begin
        $display("MISMATCH priv %s access %s addr %08x size %0d: allow %b, model %b (entry %0d)",
                 access_priv.name(), access.name(), address, size, allow, verdict.allow,
                 verdict.winner);
        for (int i = 0; i < ENTRIES; i++) begin
          $display("  entry %2d cfg %02x addr %08x", i, cfg[i], pmp_addr[i]);
        end
      end
    end
    coverage.sample(reference, verdict, access_priv, address, size, access);
  endtask

  // Every privilege and access type at one address, every legal size for data
  task automatic check_all_kinds(logic [31:0] address);
    priv_e access_priv;
    for (int p = 0; p < 2; p++) begin
      access_priv = p == 0 ? PRIV_U : PRIV_M;
      check_access(access_priv, {address[31:2], 2'b00}, 32'(SIZE_WORD), ACCESS_FETCH);
      for (int unsigned size = 0; size < 3; size++) begin
        check_access(access_priv, address & ~((32'd1 << size) - 1), size, ACCESS_LOAD);
        check_access(access_priv, address & ~((32'd1 << size) - 1), size, ACCESS_STORE);
      end
    end
  endtask

  task automatic check_random_kind(logic [31:0] address);
    access_e     access;
    int unsigned size;
    priv_e       access_priv;
    access      = access_e'(random_below(3));
    size        = access == ACCESS_FETCH ? 32'(SIZE_WORD) : random_below(3);
    access_priv = chance(50) ? PRIV_M : PRIV_U;
    check_access(access_priv, address & ~((32'd1 << size) - 1), size, access);
  endtask

  // Addresses
  function automatic logic [31:0] address_near(longint unsigned boundary);
    longint signed offset;
    longint signed target;
    offset = longint'(random_below(33)) - 16;
    target = longint'(boundary) + offset;
    if (target < 0 || target >= longint'(SpaceBytes)) return random32();
    return target[31:0];
  endfunction

  // A boundary of some entry's region, or a spot anywhere
  function automatic logic [31:0] pick_address();
    longint unsigned base;
    longint unsigned top;
    int              entry;
    int unsigned     choice;
    choice = random_below(10);
    case (choice)
      0: return random32();
      1: return chance(50) ? random_below(16) : 32'hFFFF_FFFF - random_below(16);
      default: begin
        entry = random_below(ENTRIES);
        if (cfg[entry][CfgModeLsb+:2] == ModeTor) begin
          // Either bound of a TOR entry, including an empty one
          base = (entry == 0) ? 0 : longint'(pmp_addr[entry-1]) << 2;
          top  = longint'(pmp_addr[entry]) << 2;
        end else begin
          void'(entry_region(entry, base, top));
        end
        return address_near(chance(50) ? base : top);
      end
    endcase
  endfunction

  // Entry settings
  function automatic logic [7:0] random_cfg(logic [1:0] mode);
    logic [7:0] value;
    value                = '0;
    value[CfgRead]       = chance(60);
    value[CfgWrite]      = chance(50);
    value[CfgExec]       = chance(50);
    value[CfgModeLsb+:2] = mode;
    value[CfgLock]       = chance(30);
    // The CSR file never drives these, but the check must not depend on that
    if (chance(90) && !value[CfgRead]) value[CfgWrite] = 1'b0;
    if (chance(5)) value[6:5] = 2'(random32());
    return value;
  endfunction

  function automatic logic [31:0] napot_value(logic [31:0] base_word, int ones);
    logic [31:0] low;
    if (ones >= 32) return 32'hFFFF_FFFF;
    low = (32'd1 << ones) - 1;
    return (base_word & ~((low << 1) | 32'd1)) | low;
  endfunction

  // A size drawn toward small regions with a tail to the whole space
  function automatic int random_napot_ones();
    int unsigned choice;
    choice = random_below(4);
    case (choice)
      0, 1: return random_below(4);
      2: return random_below(12);
      default: return random_below(NapotSizes);
    endcase
  endfunction

  task automatic all_off();
    for (int i = 0; i < ENTRIES; i++) begin
      cfg[i]      = '0;
      pmp_addr[i] = random32();
    end
  endtask

  // Random entries around a handful of shared word addresses
  task automatic random_entries();
    logic [31:0] pool[8];
    logic [31:0] centre;
    logic [31:0] spread;
    logic [1:0] mode;
    int unsigned off_percent;
    int unsigned choice;

    centre      = random32() >> random_below(3);
    spread      = 32'd1 << random_below(12);
    off_percent = random_below(80);
    foreach (pool[k]) pool[k] = centre + random_below(spread);

    for (int i = 0; i < ENTRIES; i++) begin
      mode   = chance(off_percent) ? ModeOff : 2'(1 + random_below(3));
      cfg[i] = random_cfg(mode);
      choice = random_below(6);
      case (choice)
        0: pmp_addr[i] = random32();
        1: pmp_addr[i] = random32() & 32'h3FFF_FFFF;
        2: pmp_addr[i] = napot_value(pool[random_below(8)], random_napot_ones());
        3: pmp_addr[i] = (i > 0) ? pmp_addr[i-1] + random_below(64) : pool[0];
        default: pmp_addr[i] = pool[random_below(8)] + random_below(4) - 2;
      endcase
    end
  endtask

  task automatic run_accesses(int unsigned count);
    for (int unsigned n = 0; n < count; n++) check_random_kind(pick_address());
  endtask

  // Edges of one entry in every privilege and access kind
  task automatic check_entry_edges(int i);
    longint unsigned base;
    longint unsigned top;
    if (!entry_region(i, base, top)) return;
    if (base >= 4) check_all_kinds(32'(base - 4));
    if (base < SpaceBytes) check_all_kinds(32'(base));
    if (top - 1 < SpaceBytes) check_all_kinds(32'(top - 1));
    if (top < SpaceBytes) check_all_kinds(32'(top));
  endtask

  // Directed sets
  task automatic directed_all_off();
    all_off();
    for (int n = 0; n < 64; n++) check_all_kinds(pick_address());
    check_all_kinds(32'h0);
    check_all_kinds(32'hFFFF_FFFF);
  endtask

  // One NAPOT entry of every size in a random slot, over a random set below
  // and above it half the time
  task automatic directed_napot_sizes();
    int slot;
    for (int ones = 0; ones < NapotSizes; ones++) begin
      for (int round = 0; round < 4; round++) begin
        if (round < 2) all_off();
        else random_entries();
        slot = random_below(ENTRIES);
        if (round < 2) slot = 0;
        cfg[slot]      = random_cfg(ModeNapot);
        cfg[slot][6:5] = 2'b00;
        pmp_addr[slot] = napot_value(random32() & 32'h3FFF_FFFF, ones);
        check_entry_edges(slot);
        run_accesses(16);
      end
    end
  endtask

  // TOR chains with empty entries, equal bounds and the extremes
  task automatic directed_tor();
    int unsigned choice;
    for (int round = 0; round < 64; round++) begin
      all_off();
      for (int i = 0; i < ENTRIES; i++) begin
        cfg[i] = random_cfg(chance(70) ? ModeTor : ModeOff);
        choice = random_below(5);
        case (choice)
          0: pmp_addr[i] = (i > 0) ? pmp_addr[i-1] : 32'd0;
          1: pmp_addr[i] = (i > 0) ? pmp_addr[i-1] - random_below(32) : 32'd0;
          2: pmp_addr[i] = chance(50) ? 32'hFFFF_FFFF : 32'h3FFF_FFFF;
          default: pmp_addr[i] = (i > 0) ? pmp_addr[i-1] + random_below(32) : random_below(32);
        endcase
      end
      for (int i = 0; i < ENTRIES; i++) check_entry_edges(i);
      run_accesses(64);
    end
  endtask

  // An inner region inside an outer one, each with its own permissions, in
  // either order of priority
  task automatic directed_overlap();
    int          inner;
    int          outer;
    logic [31:0] outer_word;
    for (int round = 0; round < 128; round++) begin
      all_off();
      inner = random_below(ENTRIES);
      outer = random_below(ENTRIES);
      if (inner == outer) outer = (inner + 1) % ENTRIES;
      outer_word = random32() & 32'h3FFF_FFFF;
      cfg[outer] = random_cfg(ModeNapot);
      pmp_addr[outer] = napot_value(outer_word, 2 + random_below(10));
      cfg[inner] = random_cfg(chance(50) ? ModeNa4 : ModeNapot);
      pmp_addr[inner] = cfg[inner][CfgModeLsb+:2] == ModeNa4 ? outer_word :
          napot_value(outer_word, random_below(2));
      check_entry_edges(inner);
      check_entry_edges(outer);
      run_accesses(32);
    end
  endtask

  // Every lock and permission setting of one region
  task automatic directed_locks();
    logic [31:0] word;
    for (int setting = 0; setting < 16; setting++) begin
      all_off();
      word                  = random32() & 32'h3FFF_FFFF;
      cfg[0]                = '0;
      cfg[0][2:0]           = 3'(setting);
      cfg[0][CfgLock]       = setting[3];
      cfg[0][CfgModeLsb+:2] = ModeNa4;
      pmp_addr[0]           = word;
      check_all_kinds({word[29:0], 2'b00});
      check_all_kinds({word[29:0], 2'b00} + 32'd4);
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned configs;
    int unsigned missed;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("configs=%d", configs)) configs = 2000;
    rng       = new(seed);
    reference = new();
    coverage  = new();
    $display("pmp testbench: seed %0d, %0d entries, %0d random sets", seed, ENTRIES, configs);

    cfg         = '0;
    pmp_addr    = '0;
    priv        = PRIV_M;
    check_addr  = '0;
    check_size  = '0;
    check_exec  = 1'b0;
    check_read  = 1'b0;
    check_write = 1'b0;
    #1;

    directed_all_off();
    directed_locks();
    directed_napot_sizes();
    directed_tor();
    directed_overlap();

    for (int unsigned n = 0; n < configs; n++) begin
      random_entries();
      run_accesses(48);
    end

    missed = coverage.report();
    $display("%0d checks, %0d mismatches, %0d coverage goals missed", checks, errors, missed);
    if (errors == 0 && missed == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "pmp testbench failed");
    end
    $finish;
  end

endmodule
