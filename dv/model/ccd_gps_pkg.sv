// =============================================================================
// ccd_gps_pkg.sv
// Two-level fluid GPS reference for surplus lag
// =============================================================================

package ccd_gps_pkg;

  localparam int GpsTenants = 16;
  localparam int GpsTconts = 1024;
  localparam int LevelSteps = 64;

  // ===========================================================================
  // Lag bounds
  // ===========================================================================

  // Every tag charge is within 0.1% of exact, so two T-CONTs' shares can drift
  // apart by twice that.
  localparam real TagRounding = 0.002;
  localparam int BucketWords = (1 << ccd_pkg::BUCKET_SHIFT) / 4096;
  localparam int WeightLimit = 32768;

  function automatic real tenant_lag_bound(int max_alloc, int hmax);
    return real'(max_alloc) + real'(hmax);
  endfunction

  // Tenant lag and lead at the start, a round in service, a round of
  // look-ahead, a round of lead at the start, one bucket of each calendar, the
  // late virtual time of the tenant's total weight and the tag rounding
  function automatic real tcont_lag_bound(int max_alloc, int hmax, int grain, int weight,
                                          int total_weight, real fluid);
    int  round_words;
    real lead;
    round_words = max_alloc + int'(ccd_pkg::MIN_GRANT) - 1;
    lead = tenant_lag_bound(max_alloc, hmax) + real'(grain) + real'(ccd_pkg::MIN_GRANT - 1);
    return lead + 3.0 * real'(round_words) + real'(2 * BucketWords * weight) +
        real'(round_words) * real'(total_weight) / real'(65536 - total_weight) + TagRounding * fluid;
  endfunction

  // ===========================================================================
  // Fluid reference
  // ===========================================================================

  // Surplus demand and words of one T-CONT in one frame
  typedef struct {
    int tenant;
    int weight_na;
    int weight_be;
    int na;
    int be;
    int got;
  } gps_tcont_t;

  class ccd_gps;

    local int port_count;
    local real share[][GpsTenants];
    local real got[][GpsTenants];
    local real last_fluid[][GpsTenants];

    local real tcont_share[][GpsTconts];
    local real tcont_got[][GpsTconts];
    local int first_weight[][GpsTconts];
    local bit tcont_started[];
    local bit tenant_varied[][GpsTenants];
    local real unplaced[][GpsTenants];
    local real sum_error;

    function new(int ports);
      port_count    = ports;
      share         = new[ports];
      got           = new[ports];
      last_fluid    = new[ports];
      tcont_share   = new[ports];
      tcont_got     = new[ports];
      first_weight  = new[ports];
      tcont_started = new[ports];
      tenant_varied = new[ports];
      unplaced      = new[ports];
      sum_error     = 0.0;
      for (int p = 0; p < ports; p++) clear(p);
    endfunction

    // -------------------------------------------------------------------------
    // Tenant level, every backlogged tenant unlimited
    // -------------------------------------------------------------------------

    function void frame(int port, int capacity_words, int tenant_weight[16],
                        bit tenant_backlogged[16], int tenant_got[16]);
      int demand[16];
      foreach (demand[t]) demand[t] = tenant_backlogged[t] ? capacity_words : 0;
      frame_capped(port, capacity_words, tenant_weight, demand, tenant_got);
    endfunction

    // -------------------------------------------------------------------------
    // Tenant level with per-tenant caps, by water filling
    // -------------------------------------------------------------------------

    // The cap of a tenant is the least of its demand and its max-rate tokens.
    // Capacity a capped tenant cannot use is shared again among the others.
    function void frame_capped(int port, int capacity_words, int tenant_weight[16],
                               int tenant_cap[16], int tenant_got[16]);
      real left;
      real fluid[16];
      bit open[16];
      real weight_open;
      bit changed;

      if (port < 0 || port >= port_count) return;
      left = real'(capacity_words);
      foreach (fluid[t]) begin
        fluid[t] = 0.0;
        open[t]  = (tenant_cap[t] > 0) && (tenant_weight[t] > 0);
      end

      // Water filling
      do begin
        changed = 1'b0;
        weight_open = 0.0;
        foreach (open[t]) if (open[t]) weight_open += real'(tenant_weight[t]);
        if (weight_open > 0.0 && left > 0.0) begin
          real level;
          level = left / weight_open;
          foreach (open[t]) begin
            if (open[t] && fluid[t] + level * real'(tenant_weight[t]) >= real'(tenant_cap[t])) begin
              left -= real'(tenant_cap[t]) - fluid[t];
              fluid[t] = real'(tenant_cap[t]);
              open[t]  = 1'b0;
              changed  = 1'b1;
            end
          end
          if (!changed) begin
            foreach (open[t]) if (open[t]) fluid[t] += level * real'(tenant_weight[t]);
            left = 0.0;
          end
        end
      end while (changed);

      foreach (fluid[t]) begin
        share[port][t] += fluid[t];
        got[port][t] += real'(tenant_got[t]);
        last_fluid[port][t] = fluid[t];
      end
    endfunction

    // -------------------------------------------------------------------------
    // T-CONT level, after the tenant level of the same frame
    // -------------------------------------------------------------------------

    // Fluid of one T-CONT at tenant level x: its non-assured words at
    // weight_na, then its best-effort words at weight_be.
    local function real fill(gps_tcont_t c, real level);
      real na_level, words;
      if (c.na + c.be <= 0) return 0.0;
      na_level = real'(c.na) / real'(c.weight_na);
      if (level <= na_level) return level * real'(c.weight_na);
      words = real'(c.na) + (level - na_level) * real'(c.weight_be);
      return (words < real'(c.na + c.be)) ? words : real'(c.na + c.be);
    endfunction

    // Each tenant's fluid of the frame is shared among its T-CONTs with
    // surplus demand by water filling. The level is found by bisection, since
    // the fluid of a T-CONT is piecewise linear in it. A tenant is marked
    // varied when a T-CONT's class weight differs from the first frame, or a
    // T-CONT reaches the end of its non-assured words in the fluid, because
    // the share of a T-CONT then no longer follows one fixed weight ratio.
    function void frame_tconts(int port, gps_tcont_t tcont[GpsTconts]);
      real level_low [GpsTenants];
      real level_high[GpsTenants];
      real demand    [GpsTenants];
      real placed    [GpsTenants];
      int  members   [GpsTenants] [$];

      if (port < 0 || port >= port_count) return;

      // Level that fills every T-CONT
      foreach (demand[t]) begin
        demand[t]     = 0.0;
        placed[t]     = 0.0;
        level_low[t]  = 0.0;
        level_high[t] = 0.0;
      end
      foreach (tcont[i]) begin
        real top;
        gps_tcont_t c;
        c = tcont[i];
        if (c.na + c.be <= 0) continue;
        top = real'(c.na) / real'(c.weight_na) + real'(c.be) / real'(c.weight_be);
        if (top > level_high[c.tenant]) level_high[c.tenant] = top;
        demand[c.tenant] += real'(c.na + c.be);
        members[c.tenant].push_back(i);
      end

      // Level of each tenant
      for (int t = 0; t < GpsTenants; t++) begin
        if (last_fluid[port][t] >= demand[t]) begin
          unplaced[port][t] += last_fluid[port][t] - demand[t];
          level_low[t] = level_high[t];
          continue;
        end
        for (int step = 0; step < LevelSteps; step++) begin
          real middle, sum;
          middle = 0.5 * (level_low[t] + level_high[t]);
          sum = 0.0;
          foreach (members[t][n]) sum += fill(tcont[members[t][n]], middle);
          if (sum < last_fluid[port][t]) level_low[t] = middle;
          else level_high[t] = middle;
        end
      end

      // Shares, words and the steady-weight mark
      foreach (tcont[i]) begin
        gps_tcont_t c;
        int weight;
        real fluid;
        c = tcont[i];
        weight = 0;
        fluid = 0.0;
        if (c.na + c.be > 0) begin
          weight = (c.na > 0) ? c.weight_na : c.weight_be;
          fluid  = fill(c, level_low[c.tenant]);
          if (fluid >= real'(c.na) && c.na > 0) tenant_varied[port][c.tenant] = 1'b1;
          if (c.na == 0 && fluid >= real'(c.be)) tenant_varied[port][c.tenant] = 1'b1;
        end
        if (!tcont_started[port]) first_weight[port][i] = weight;
        else if (weight != first_weight[port][i]) tenant_varied[port][c.tenant] = 1'b1;
        tcont_share[port][i] += fluid;
        tcont_got[port][i] += real'(c.got);
        placed[c.tenant] += fluid;
      end
      tcont_started[port] = 1'b1;

      // The T-CONT shares must add up to the tenant's fluid or its demand
      foreach (placed[t]) begin
        real error;
        error = placed[t] - ((last_fluid[port][t] < demand[t]) ? last_fluid[port][t] : demand[t]);
        if (error < 0.0) error = -error;
        if (error > sum_error) sum_error = error;
      end
    endfunction

    // -------------------------------------------------------------------------
    // Results
    // -------------------------------------------------------------------------

    function real lag(int port, int tenant);
      if (port < 0 || port >= port_count || tenant < 0 || tenant >= GpsTenants) return 0.0;
      return share[port][tenant] - got[port][tenant];
    endfunction

    function real fluid_share(int port, int tenant);
      if (port < 0 || port >= port_count || tenant < 0 || tenant >= GpsTenants) return 0.0;
      return share[port][tenant];
    endfunction

    function real tcont_lag(int port, int tcont);
      if (port < 0 || port >= port_count || tcont < 0 || tcont >= GpsTconts) return 0.0;
      return tcont_share[port][tcont] - tcont_got[port][tcont];
    endfunction

    function real tcont_fluid(int port, int tcont);
      if (port < 0 || port >= port_count || tcont < 0 || tcont >= GpsTconts) return 0.0;
      return tcont_share[port][tcont];
    endfunction

    function real tcont_words(int port, int tcont);
      if (port < 0 || port >= port_count || tcont < 0 || tcont >= GpsTconts) return 0.0;
      return tcont_got[port][tcont];
    endfunction

    // Tenant fluid left over after every T-CONT of the tenant was filled
    function real tenant_unplaced(int port, int tenant);
      if (port < 0 || port >= port_count || tenant < 0 || tenant >= GpsTenants) return 0.0;
      return unplaced[port][tenant];
    endfunction

    // Largest difference between a tenant's fluid and the sum of its T-CONT shares
    function real fill_error();
      return sum_error;
    endfunction

    function bit tenant_steady(int port, int tenant);
      if (port < 0 || port >= port_count || tenant < 0 || tenant >= GpsTenants) return 1'b0;
      return !tenant_varied[port][tenant];
    endfunction

    function void clear(int port);
      for (int t = 0; t < GpsTenants; t++) begin
        share[port][t]         = 0.0;
        got[port][t]           = 0.0;
        last_fluid[port][t]    = 0.0;
        tenant_varied[port][t] = 1'b0;
        unplaced[port][t]      = 0.0;
      end
      for (int i = 0; i < GpsTconts; i++) begin
        tcont_share[port][i]  = 0.0;
        tcont_got[port][i]    = 0.0;
        first_weight[port][i] = 0;
      end
      tcont_started[port] = 1'b0;
    endfunction

  endclass

endpackage
