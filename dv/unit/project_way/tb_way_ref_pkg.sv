// Reference of one projection way: prediction, read set, best hit and candidate.
package tb_way_ref_pkg;
  import lst_pkg::*;

  typedef lst_hit_t hit_queue_t[$];
  typedef int bin_queue_t[$];

  // LAYER ROLES
  // Projection layer k of engine A is layer 4 + k, of engine B layer 1 + k
  function automatic int proj_layer(input bit engine, input int k);
    return engine ? k : 3 + k;
  endfunction

  // Seed layers: role 0 X, 1 Y, 2 seed
  function automatic int seed_layer(input bit engine, input int role);
    return engine ? 3 + role : role;
  endfunction

  // PREDICTION
  function automatic longint phi_prediction(input lst_pred_t pred, input lst_par_t par);
    longint sum;
    sum = longint'(pred.c_curv) * longint'(par.curv) + longint'(pred.c_phi0) * longint'(par.phi0);
    return ((sum + 2048) >>> 12) + longint'(pred.off_phi);
  endfunction

  function automatic longint z_prediction(input lst_pred_t pred, input lst_par_t par);
    longint sum;
    sum = longint'(pred.c_z0) * longint'(par.z0) + longint'(pred.c_tanl) * longint'(par.tanl);
    return ((sum + 2048) >>> 12) + longint'(pred.off_z);
  endfunction

  // Signed floor bin of a strip, not clamped
  function automatic longint strip_bin(input lst_ing_tab_t ing, input longint strip);
    return (strip - longint'(ing.phi_low)) >>> ing.shift;
  endfunction

  function automatic longint magnitude(input longint value);
    return (value < 0) ? -value : value;
  endfunction

  function automatic bit occupied(input hit_queue_t hits, input longint bin);
    foreach (hits[i]) begin
      if (longint'(hits[i].bin) == bin) return 1'b1;
    end
    return 1'b0;
  endfunction

  // READ SET
  // The span pb - range .. pb + range inside the layer, cut to the bin_total of
  // phi_pred - win_phi and phi_pred + win_phi. Both clip bounds stay signed,
  // so a window wholly outside the layer reads nothing.
  function automatic bin_queue_t read_set(input int bin_total, input lst_proj_tab_t proj,
                                          input lst_ing_tab_t ing, input lst_par_t par,
                                          input hit_queue_t hits);
    bin_queue_t set;
    longint phi_pred;
    longint pb;
    longint low;
    longint high;
    phi_pred = phi_prediction(proj.pred, par);
    pb = strip_bin(ing, phi_pred);
    low = pb - longint'(proj.bin_range);
    high = pb + longint'(proj.bin_range);
    if (low < 0) low = 0;
    if (high > longint'(bin_total) - 1) high = longint'(bin_total) - 1;
    if (low < strip_bin(ing, phi_pred - longint'(proj.win_phi))) begin
      low = strip_bin(ing, phi_pred - longint'(proj.win_phi));
    end
    if (high > strip_bin(ing, phi_pred + longint'(proj.win_phi))) begin
      high = strip_bin(ing, phi_pred + longint'(proj.win_phi));
    end
    for (longint b = low; b <= high; b++) begin
      if (occupied(hits, b)) set.push_back(int'(b));
    end
    return set;
  endfunction

  // BEST HIT
  // Over the whole span, as the specification reads it without the clip
  function automatic bit best_hit(input int bin_total, input lst_proj_tab_t proj,
                                  input lst_ing_tab_t ing, input lst_par_t par,
                                  input hit_queue_t hits, output lst_hit_t best);
    longint phi_pred;
    longint z_pred;
    longint pb;
    longint best_residual;
    bit found;
    phi_pred = phi_prediction(proj.pred, par);
    z_pred = z_prediction(proj.pred, par);
    pb = strip_bin(ing, phi_pred);
    found = 1'b0;
    best = '0;
    best_residual = 0;
    foreach (hits[i]) begin
      longint bin;
      longint residual;
      bin = longint'(hits[i].bin);
      residual = magnitude(longint'(hits[i].phi) - phi_pred);
      if (bin < pb - longint'(proj.bin_range) || bin > pb + longint'(proj.bin_range)) continue;
      if (bin < 0 || bin >= longint'(bin_total)) continue;
      if (residual > longint'(proj.win_phi)) continue;
      if (magnitude(longint'(hits[i].z) - z_pred) > longint'(proj.win_z)) continue;
      if (!found || residual < best_residual
          || (residual == best_residual && hits[i].id < best.id)) begin
        found = 1'b1;
        best = hits[i];
        best_residual = residual;
      end
    end
    return found;
  endfunction

  // Layers where two window hits share the smallest residual
  function automatic int tied_layers(input int bin_total, input lst_eng_tab_t tab, input bit engine,
                                     input lst_par_t par, input hit_queue_t hits[3]);
    int count;
    count = 0;
    for (int k = 0; k < 3; k++) begin
      lst_hit_t   best;
      hit_queue_t others;
      lst_hit_t   second;
      if (!best_hit(
              bin_total, tab.proj[k], tab.ing[proj_layer(engine, k)], par, hits[k], best
          )) begin
        continue;
      end
      foreach (hits[k][i]) if (hits[k][i].id != best.id) others.push_back(hits[k][i]);
      if (best_hit(
              bin_total, tab.proj[k], tab.ing[proj_layer(engine, k)], par, others, second
          ) && magnitude(
              longint'(second.phi) - phi_prediction(tab.proj[k].pred, par)
          ) == magnitude(
              longint'(best.phi) - phi_prediction(tab.proj[k].pred, par)
          )) begin
        count++;
      end
    end
    return count;
  endfunction

  // CANDIDATE
  // Returns 0 when the triplet has fewer hits than min_hits
  function automatic bit candidate(input int bin_total, input lst_eng_tab_t tab, input bit engine,
                                   input lst_trip_t t, input hit_queue_t hits[3],
                                   output lst_cand_t c);
    int found;
    int need;
    lst_hit_t seed_hits[3];
    c = '0;
    c.engine = engine;
    c.seed_idx = t.seed_idx;
    c.item = t.item;
    c.road = t.road;
    c.ka = t.ka;
    c.kb = t.kb;
    c.kc = t.kc;
    c.par = t.par;
    seed_hits = '{t.hit_x, t.hit_y, t.hit_s};
    for (int role = 0; role < 3; role++) begin
      int layer;
      layer = seed_layer(engine, role);
      c.mask[layer] = 1'b1;
      c.id[layer] = seed_hits[role].id;
      c.phi[layer] = seed_hits[role].phi;
      c.z[layer] = seed_hits[role].z;
    end
    found = 3;
    for (int k = 0; k < 3; k++) begin
      lst_hit_t best;
      int layer;
      layer = proj_layer(engine, k);
      if (best_hit(bin_total, tab.proj[k], tab.ing[layer], t.par, hits[k], best)) begin
        found++;
        c.mask[layer] = 1'b1;
        c.id[layer] = best.id;
        c.phi[layer] = best.phi;
        c.z[layer] = best.z;
      end
    end
    need = (int'(tab.min_hits) < 3) ? 3 : int'(tab.min_hits);
    return found >= need;
  endfunction

endpackage
