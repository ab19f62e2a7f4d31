package sar_ram_pkg;

  localparam int unsigned FlopMaxBits = 4096;

  // macro shapes of the process kit
  localparam int unsigned MacroKinds = 9;
  localparam int unsigned MacroDepth[MacroKinds] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int unsigned MacroWidth[MacroKinds] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};

  // Costs are footprints in units of 0.01 um2. A macro counts with its 2 um placement halo on
  // every side, which keeps the many small macros from winning on raw area alone. A flop bit
  // counts 0.53 um2, as a 128 x 32 flop array synthesizes at the slow corner.
  localparam int unsigned MacroCost[MacroKinds] = '{
      14455,  // 64 x 21
      17110,  // 64 x 25
      18630,  // 64 x 28
      189230,  // 64 x 256
      53043,  // 128 x 64
      56856,  // 256 x 32
      59478,  // 256 x 34
      327800,  // 256 x 256
      415070  // 2048 x 39
  };
  localparam int unsigned FlopBitCost = 53;

  // tail kinds beyond the macros
  localparam int unsigned TailFlops = MacroKinds;
  localparam int unsigned TailNone = MacroKinds + 1;

  localparam longint unsigned NoCost = 64'hffff_ffff_ffff_ffff;

  typedef struct packed {
    logic [3:0] main_kind;
    logic [3:0] tail_kind;
  } plan_t;

  function automatic int unsigned kind_depth(int unsigned kind);
    if (kind < MacroKinds) begin
      return MacroDepth[kind];
    end
    return 1;
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    if (kind < MacroKinds) begin
      return MacroWidth[kind];
    end
    return 1;
  endfunction

  function automatic int unsigned kind_columns(int unsigned width, int unsigned kind);
    return (width + kind_width(kind) - 1) / kind_width(kind);
  endfunction

  // main rows of one macro kind, then the entries left over in a tail of another kind
  function automatic longint unsigned plan_cost(int unsigned width, int unsigned depth,
                                                int unsigned main_kind, int unsigned tail_kind);
    int unsigned main_rows;
    int unsigned left;
    int unsigned tail_rows;
    longint unsigned cost;

    main_rows = depth / kind_depth(main_kind);
    left = depth - main_rows * kind_depth(main_kind);
    cost = longint'(main_rows) * kind_columns(width, main_kind) * MacroCost[main_kind];

    if (tail_kind == TailNone) begin
      return (left == 0) ? cost : NoCost;
    end
    if (left == 0) begin
      return NoCost;
    end
    if (tail_kind == TailFlops) begin
      return (left * width <= FlopMaxBits) ? cost + longint'(left) * width * FlopBitCost : NoCost;
    end
    tail_rows = (left + kind_depth(tail_kind) - 1) / kind_depth(tail_kind);
    return cost + longint'(tail_rows) * kind_columns(width, tail_kind) * MacroCost[tail_kind];
  endfunction

  function automatic plan_t best_plan(int unsigned width, int unsigned depth);
    plan_t best;
    longint unsigned best_cost;
    longint unsigned cost;

    best = '{main_kind: 4'(0), tail_kind: 4'(TailNone)};
    best_cost = NoCost;
    for (int unsigned main_kind = 0; main_kind < MacroKinds; main_kind++) begin
      for (int unsigned tail_kind = 0; tail_kind <= TailNone; tail_kind++) begin
        cost = plan_cost(width, depth, main_kind, tail_kind);
        if (cost < best_cost) begin
          best = '{main_kind: 4'(main_kind), tail_kind: 4'(tail_kind)};
          best_cost = cost;
        end
      end
    end
    return best;
  endfunction

endpackage
