// =============================================================================
// ccd_gps_pkg.sv
// Fluid GPS reference for tenant surplus lag
// =============================================================================

package ccd_gps_pkg;

  localparam int GpsTenants = 16;

  class ccd_gps;

    local int port_count;
    local real share[][GpsTenants];
    local real got[][GpsTenants];

    function new(int ports);
      port_count = ports;
      share = new[ports];
      got = new[ports];
      foreach (share[p, t]) begin
        share[p][t] = 0.0;
        got[p][t]   = 0.0;
      end
    endfunction

    // -------------------------------------------------------------------------
    // One frame, every backlogged tenant unlimited
    // -------------------------------------------------------------------------

    function void frame(int port, int capacity_words, int tenant_weight[16],
                        bit tenant_backlogged[16], int tenant_got[16]);
      int demand[16];
      foreach (demand[t]) demand[t] = tenant_backlogged[t] ? capacity_words : 0;
      frame_capped(port, capacity_words, tenant_weight, demand, tenant_got);
    endfunction

    // -------------------------------------------------------------------------
    // One frame with per-tenant caps, by water filling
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
      end
    endfunction

    function real lag(int port, int tenant);
      if (port < 0 || port >= port_count || tenant < 0 || tenant >= GpsTenants) return 0.0;
      return share[port][tenant] - got[port][tenant];
    endfunction

    function real fluid_share(int port, int tenant);
      if (port < 0 || port >= port_count || tenant < 0 || tenant >= GpsTenants) return 0.0;
      return share[port][tenant];
    endfunction

    function void clear(int port);
      for (int t = 0; t < GpsTenants; t++) begin
        share[port][t] = 0.0;
        got[port][t]   = 0.0;
      end
    endfunction

  endclass

endpackage
