// Behavioral model of triplets, seed parameters, R-z test and projection.
package tb_seed_model_pkg;
  import lst_pkg::*;

  typedef lst_hit_t hit_list_t[$];
  typedef int int_list_t[$];
  typedef lst_trip_t trip_list_t[$];

  localparam longint PAR_HIGH = 131071;
  localparam longint PAR_LOW = -131072;

  // LAYER CONTENT
  function automatic bit occupied(input hit_list_t hits, input int bin);
    foreach (hits[i]) begin
      if (int'(hits[i].bin) == bin) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Newest first, that is descending id for a list kept in id order
  function automatic hit_list_t bin_hits(input hit_list_t hits, input int bin);
    hit_list_t found;
    for (int i = hits.size() - 1; i >= 0; i--) begin
      if (int'(hits[i].bin) == bin) found.push_back(hits[i]);
    end
    return found;
  endfunction

  // ALIGNMENT AND MAP
  function automatic int align_base(input lst_align_tab_t tab, input int seed_bin);
    longint product;
    product = longint'(seed_bin) * longint'(tab.ratio);
    return int'((product + 8192) >>> 14) + int'(tab.offset);
  endfunction

  function automatic bit window_bit(input lst_cfg_t cfg, input lst_align_tab_t tab, input int base,
                                    input int position, input hit_list_t hits);
    int bin;
    if (position < 0 || position >= int'(cfg.window_size)) return 1'b0;
    bin = tab.reverse ? base - position : base + position;
    if (bin < 0 || bin >= int'(cfg.bin_count)) return 1'b0;
    return occupied(hits, bin);
  endfunction

  // Window position of mask bit i, or -1 when it lies past the window
  function automatic int road_position(input lst_cfg_t cfg, input lst_map_entry_t entry,
                                       input bit neg, input int layer, input int i);
    int p;
    p = (layer == 0) ? int'(entry.first_x) + i : int'(entry.first_y) + i;
    if (p > int'(cfg.window_size) - 1) return -1;
    return neg ? int'(cfg.window_size) - 1 - p : p;
  endfunction

  function automatic logic [3:0] road_mask(input lst_map_entry_t entry, input int layer);
    return (layer == 0) ? entry.mask_x : entry.mask_y;
  endfunction

  function automatic lst_map_entry_t road_entry(input lst_cfg_t cfg, input lst_eng_tab_t tab,
                                                input int road);
    return tab.map[road%(cfg.road_count/2)];
  endfunction

  function automatic bit road_fires(input lst_cfg_t cfg, input lst_eng_tab_t tab, input int road,
                                    input int base_x, input int base_y, input hit_list_t hits_x,
                                    input hit_list_t hits_y);
    lst_map_entry_t entry;
    bit neg;
    bit [1:0] hit;
    entry = road_entry(cfg, tab, road);
    neg   = (road >= int'(cfg.road_count) / 2);
    if (neg ? !entry.neg_en : !entry.pos_en) return 1'b0;
    hit = '0;
    for (int layer = 0; layer < 2; layer++) begin
      for (int i = 0; i < 4; i++) begin
        if (road_mask(entry, layer) [i]) begin
          int p;
          p = road_position(cfg, entry, neg, layer, i);
          if (layer == 0) hit[0] |= window_bit(cfg, tab.align[0], base_x, p, hits_x);
          else hit[1] |= window_bit(cfg, tab.align[1], base_y, p, hits_y);
        end
      end
    end
    return hit == 2'b11;
  endfunction

  // TRIPLETS
  // Occupied bin_list of the road's used positions, ascending
  function automatic int_list_t road_bins(input lst_cfg_t cfg, input lst_eng_tab_t tab,
                                          input int road, input int layer, input int base,
                                          input hit_list_t hits);
    lst_map_entry_t entry;
    bit neg;
    int_list_t bin_list;
    entry = road_entry(cfg, tab, road);
    neg   = (road >= int'(cfg.road_count) / 2);
    for (int i = 0; i < 4; i++) begin
      if (road_mask(entry, layer) [i]) begin
        int p;
        int bin;
        p = road_position(cfg, entry, neg, layer, i);
        if (p >= 0) begin
          bin = tab.align[layer].reverse ? base - p : base + p;
          if (bin >= 0 && bin < int'(cfg.bin_count) && occupied(hits, bin)) bin_list.push_back(bin);
        end
      end
    end
    bin_list.sort();
    return bin_list;
  endfunction

  // KA or KC: bin of the lowest set mask bit, kept to 9 bits
  function automatic bin_t road_first_bin(input lst_cfg_t cfg, input lst_eng_tab_t tab,
                                          input int road, input int layer, input int base);
    lst_map_entry_t entry;
    bit neg;
    int low;
    int p;
    entry = road_entry(cfg, tab, road);
    neg   = (road >= int'(cfg.road_count) / 2);
    low   = 0;
    for (int i = 3; i >= 0; i--) begin
      if (road_mask(entry, layer) [i]) low = i;
    end
    p = ((layer == 0) ? int'(entry.first_x) : int'(entry.first_y)) + low;
    if (neg) p = int'(cfg.window_size) - 1 - p;
    return bin_t'(tab.align[layer].reverse ? base - p : base + p);
  endfunction

  function automatic par_t sat18(input longint value);
    if (value > PAR_HIGH) return par_t'(PAR_HIGH);
    if (value < PAR_LOW) return par_t'(PAR_LOW);
    return par_t'(value);
  endfunction

  function automatic lst_par_t seed_params(input lst_eng_tab_t tab, input lst_hit_t s,
                                           input lst_hit_t x, input lst_hit_t y);
    lst_par_t par;
    longint   value[4];
    for (int j = 0; j < 4; j++) begin
      longint sum;
      longint v[3];
      if (j < 2) begin
        v[0] = longint'(s.phi);
        v[1] = longint'(x.phi);
        v[2] = longint'(y.phi);
      end else begin
        v[0] = longint'(s.z);
        v[1] = longint'(x.z);
        v[2] = longint'(y.z);
      end
      sum = 2048;
      for (int i = 0; i < 3; i++) sum += longint'(tab.seed_coef[j][i]) * v[i];
      value[j] = sum >>> 12;
    end
    par.curv = sat18(value[0]);
    par.phi0 = sat18(value[1]);
    par.z0   = sat18(value[2]);
    par.tanl = sat18(value[3]);
    return par;
  endfunction

  function automatic bit rz_pass(input lst_cfg_t cfg, input lst_eng_tab_t tab, input lst_hit_t s,
                                 input lst_hit_t x, input lst_hit_t y);
    longint d;
    if (!cfg.rz_en) return 1'b1;
    d = (longint'(y.z) - longint'(s.z)) * longint'(tab.rz.drx)
        - (longint'(x.z) - longint'(s.z)) * longint'(tab.rz.dry);
    if (d < 0) d = -d;
    return d <= longint'(tab.rz.tol);
  endfunction

  // Every triplet of one road in order, passing or not
  function automatic trip_list_t road_triplets(input lst_cfg_t cfg, input lst_eng_tab_t tab,
                                               input lst_road_t road, input hit_list_t hits_x,
                                               input hit_list_t hits_y, ref bit pass[$]);
    trip_list_t trips;
    int_list_t bins_x;
    int_list_t bins_y;
    hit_list_t list_x;
    hit_list_t list_y;
    int base_x;
    int base_y;
    base_x = int'(road.ctx.base_x);
    base_y = int'(road.ctx.base_y);
    bins_x = road_bins(cfg, tab, int'(road.road), 0, base_x, hits_x);
    bins_y = road_bins(cfg, tab, int'(road.road), 1, base_y, hits_y);
    foreach (bins_x[b]) list_x = {list_x, bin_hits(hits_x, bins_x[b])};
    foreach (bins_y[b]) list_y = {list_y, bin_hits(hits_y, bins_y[b])};
    foreach (list_x[i]) begin
      foreach (list_y[k]) begin
        lst_trip_t t;
        t = '0;
        t.seed_idx = road.ctx.seed.seed_idx;
        t.road = road.road;
        t.hit_s = road.ctx.seed.hit;
        t.hit_x = list_x[i];
        t.hit_y = list_y[k];
        t.ka = road_first_bin(cfg, tab, int'(road.road), 0, base_x);
        t.kb = road.ctx.seed.hit.bin;
        t.kc = road_first_bin(cfg, tab, int'(road.road), 1, base_y);
        t.par = seed_params(tab, road.ctx.seed.hit, list_x[i], list_y[k]);
        trips.push_back(t);
        pass.push_back(rz_pass(cfg, tab, road.ctx.seed.hit, list_x[i], list_y[k]));
      end
    end
    return trips;
  endfunction

  // Expected expand output of one road: the passing triplets, and on the
  // seed hit's last road the last flag, on a closing item when the final
  // triplet is missing or fails.
  function automatic trip_list_t expand_road(input lst_cfg_t cfg, input lst_eng_tab_t tab,
                                             input lst_road_t road, input hit_list_t hits_x,
                                             input hit_list_t hits_y);
    trip_list_t all;
    trip_list_t kept;
    bit pass[$];
    all = road_triplets(cfg, tab, road, hits_x, hits_y, pass);
    foreach (all[i]) begin
      if (pass[i]) kept.push_back(all[i]);
    end
    if (road.last) begin
      if (all.size() != 0 && pass[all.size()-1]) begin
        kept[kept.size()-1].last = 1'b1;
      end else begin
        lst_trip_t closing;
        closing = '0;
        closing.seed_idx = road.ctx.seed.seed_idx;
        closing.last = 1'b1;
        closing.none = 1'b1;
        kept.push_back(closing);
      end
    end
    return kept;
  endfunction

  // PROJECTION
  function automatic longint predict_phi(input lst_pred_t pred, input lst_par_t par);
    return ((longint'(pred.c_curv) * longint'(par.curv) + longint'(pred.c_phi0) * longint'(par.phi0)
             + 2048) >>> 12) + longint'(pred.off_phi);
  endfunction

  function automatic longint predict_z(input lst_pred_t pred, input lst_par_t par);
    return ((longint'(pred.c_z0) * longint'(par.z0) + longint'(pred.c_tanl) * longint'(par.tanl)
             + 2048) >>> 12) + longint'(pred.off_z);
  endfunction

  // Best hit of one projection layer; returns 0 when the layer has none
  function automatic bit project_layer(input lst_cfg_t cfg, input lst_proj_tab_t proj,
                                       input lst_ing_tab_t ing, input lst_par_t par,
                                       input hit_list_t hits, output lst_hit_t best);
    longint phi_pred;
    longint z_pred;
    longint pb;
    longint best_res;
    bit found;
    phi_pred = predict_phi(proj.pred, par);
    z_pred = predict_z(proj.pred, par);
    pb = (phi_pred - longint'(ing.phi_low)) >>> ing.shift;
    found = 1'b0;
    best = '0;
    best_res = 0;
    for (longint b = pb - longint'(proj.bin_range); b <= pb + longint'(proj.bin_range); b++) begin
      if (b >= 0 && b < longint'(cfg.bin_count)) begin
        foreach (hits[i]) begin
          if (longint'(hits[i].bin) == b) begin
            longint dphi;
            longint dz;
            dphi = longint'(hits[i].phi) - phi_pred;
            dz   = longint'(hits[i].z) - z_pred;
            if (dphi < 0) dphi = -dphi;
            if (dz < 0) dz = -dz;
            if (dphi <= longint'(proj.win_phi) && dz <= longint'(proj.win_z)) begin
              if (!found || dphi < best_res || (dphi == best_res && hits[i].id < best.id)) begin
                found = 1'b1;
                best = hits[i];
                best_res = dphi;
              end
            end
          end
        end
      end
    end
    return found;
  endfunction

  // Layer index 0..5 of the seed, X, Y and projection layers
  function automatic int layer_index(input bit engine, input int role);
    // role 0 X, 1 Y, 2 seed, 3..5 projection layers in ascending order
    if (!engine) return role;
    return (role < 3) ? role + 3 : role - 3;
  endfunction

  // Candidate of one triplet; returns 0 when it has too few hits
  function automatic bit project_triplet(input lst_cfg_t cfg, input lst_eng_tab_t tab,
                                         input bit engine, input lst_trip_t t,
                                         input hit_list_t proj_hits[3], output lst_cand_t c);
    int hit_count;
    int need;
    lst_hit_t role_hit[6];
    bit role_found[6];
    c = '0;
    c.engine = engine;
    c.seed_idx = t.seed_idx;
    c.item = t.item;
    c.road = t.road;
    c.ka = t.ka;
    c.kb = t.kb;
    c.kc = t.kc;
    c.par = t.par;
    role_hit[0] = t.hit_x;
    role_hit[1] = t.hit_y;
    role_hit[2] = t.hit_s;
    role_found[0] = 1'b1;
    role_found[1] = 1'b1;
    role_found[2] = 1'b1;
    hit_count = 3;
    for (int k = 0; k < 3; k++) begin
      int layer;
      layer = layer_index(engine, 3 + k);
      role_found[3+k] =
          project_layer(cfg, tab.proj[k], tab.ing[layer], t.par, proj_hits[k], role_hit[3+k]);
      if (role_found[3+k]) hit_count++;
    end
    for (int role = 0; role < 6; role++) begin
      int layer;
      layer = layer_index(engine, role);
      if (role_found[role]) begin
        c.mask[layer] = 1'b1;
        c.id[layer] = role_hit[role].id;
        c.phi[layer] = role_hit[role].phi;
        c.z[layer] = role_hit[role].z;
      end
    end
    need = (int'(tab.min_hits) < 3) ? 3 : int'(tab.min_hits);
    return hit_count >= need;
  endfunction

endpackage
