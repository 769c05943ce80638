// Stimulus builders and read counts of the projection bench.
package tb_project_pkg;
  import lst_pkg::*;
  import tb_seed_model_pkg::*;

  typedef lst_trip_t trip_queue_t[$];

  // RANDOM STIMULUS
  function automatic int random_int(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  function automatic lst_eng_tab_t random_tab(input bit engine);
    lst_eng_tab_t tab;
    tab = '0;
    for (int k = 0; k < 3; k++) begin
      int layer;
      layer = layer_index(engine, 3 + k);
      tab.ing[layer].phi_low = phi_t'($urandom_range(300));
      tab.ing[layer].phi_high = '1;
      tab.ing[layer].shift = 3'($urandom_range(4, 2));
      tab.proj[k].pred.c_curv = coef_t'(random_int(-2048, 2048));
      tab.proj[k].pred.c_phi0 = coef_t'(4096);
      tab.proj[k].pred.off_phi = 20'(random_int(-64, 64));
      tab.proj[k].pred.c_z0 = coef_t'(4096);
      tab.proj[k].pred.c_tanl = coef_t'(random_int(-4096, 4096));
      tab.proj[k].pred.off_z = 16'(random_int(-50, 50));
      tab.proj[k].bin_range = 3'($urandom_range(7));
      tab.proj[k].win_phi = phi_t'($urandom_range(40));
      tab.proj[k].win_z = 12'($urandom_range(400));
    end
    tab.min_hits = 3'($urandom_range(7));
    return tab;
  endfunction

  // Hits binned as the layer's binning table says; phi on a coarse grid so
  // that equal residuals are common
  function automatic hit_list_t random_layer(input lst_ing_tab_t ing, input int bin_count,
                                             input int count, input int phi_lo, input int phi_hi,
                                             input int grid);
    hit_list_t hits;
    for (int i = 0; i < count; i++) begin
      lst_hit_t h;
      int phi;
      int top;
      // Keep every hit inside the layer window, as ingest does
      top = int'(ing.phi_low) + (bin_count << ing.shift) - 1;
      phi = random_int(phi_lo, phi_hi) / grid * grid;
      if (phi < int'(ing.phi_low)) phi = int'(ing.phi_low);
      if (phi > top) phi = top;
      h.id  = hit_id_t'(i);
      h.phi = phi_t'(phi);
      h.bin = bin_t'((phi - int'(ing.phi_low)) >> ing.shift);
      h.z   = z_t'(random_int(-400, 400));
      hits.push_back(h);
    end
    return hits;
  endfunction

  function automatic lst_trip_t random_trip(input int seed_idx, input int item, input bit last,
                                            input int phi_lo, input int phi_hi);
    lst_trip_t t;
    t = '0;
    t.seed_idx = cnt_t'(seed_idx);
    t.item = item_t'(item);
    t.road = ROAD_W'($urandom_range(127));
    t.last = last;
    t.hit_s = lst_hit_t'({$urandom, $urandom});
    t.hit_x = lst_hit_t'({$urandom, $urandom});
    t.hit_y = lst_hit_t'({$urandom, $urandom});
    t.ka = bin_t'($urandom);
    t.kb = bin_t'($urandom);
    t.kc = bin_t'($urandom);
    t.par.curv = par_t'(random_int(-200, 200));
    t.par.phi0 = par_t'(random_int(phi_lo, phi_hi));
    t.par.z0 = par_t'(random_int(-300, 300));
    t.par.tanl = par_t'(random_int(-200, 200));
    // Extreme parameters now and then, far outside every layer
    if ($urandom_range(49) == 0) t.par.phi0 = par_t'(18'h1FFFF);
    if ($urandom_range(49) == 0) t.par.phi0 = par_t'(18'h20000);
    return t;
  endfunction

  // A triplet whose prediction on every layer is phi0, one to one
  function automatic lst_trip_t plain_trip(input int seed_idx, input int phi0);
    lst_trip_t t;
    t = random_trip(seed_idx, 0, 1'b1, 0, 10);
    t.par = '0;
    t.par.phi0 = par_t'(phi0);
    return t;
  endfunction

  // Prediction of every layer equal to phi0 and z0
  function automatic void plain_layers(input bit engine, inout lst_eng_tab_t tab);
    for (int k = 0; k < 3; k++) begin
      tab.proj[k].pred = '0;
      tab.proj[k].pred.c_phi0 = coef_t'(4096);
      tab.proj[k].pred.c_z0 = coef_t'(4096);
      tab.ing[layer_index(engine, 3+k)].phi_high = '1;
    end
  endfunction

  // READ AND TIE COUNTS
  // Occupied bins that the item's phi windows can reach inside its spans
  function automatic int clipped_bins(input bit engine, input int bin_count,
                                      input lst_eng_tab_t tab, input hit_list_t lists[3],
                                      input lst_trip_t t);
    int count;
    count = 0;
    for (int k = 0; k < 3; k++) begin
      longint offset;
      longint pb;
      longint first;
      longint last;
      int layer;
      int shift;
      layer = layer_index(engine, 3 + k);
      shift = int'(tab.ing[layer].shift);
      offset = predict_phi(tab.proj[k].pred, t.par) - longint'(tab.ing[layer].phi_low);
      pb = offset >>> shift;
      first = (offset - longint'(tab.proj[k].win_phi)) >>> shift;
      last = (offset + longint'(tab.proj[k].win_phi)) >>> shift;
      if (first < pb - longint'(tab.proj[k].bin_range))
        first = pb - longint'(tab.proj[k].bin_range);
      if (last > pb + longint'(tab.proj[k].bin_range)) last = pb + longint'(tab.proj[k].bin_range);
      if (first < 0) first = 0;
      if (last > longint'(bin_count) - 1) last = longint'(bin_count) - 1;
      for (int b = int'(first); b <= int'(last); b++) count += int'(occupied(lists[k], b));
    end
    return count;
  endfunction

  // Counts projection layers where two inside hits share the best residual
  function automatic int tie_count(input bit engine, input lst_eng_tab_t tab,
                                   input hit_list_t lists[3], input lst_trip_t t);
    int count;
    count = 0;
    for (int k = 0; k < 3; k++) begin
      longint phi_pred;
      longint z_pred;
      longint pb;
      longint best;
      int at_best;
      int layer;
      layer = layer_index(engine, 3 + k);
      phi_pred = predict_phi(tab.proj[k].pred, t.par);
      z_pred = predict_z(tab.proj[k].pred, t.par);
      pb = (phi_pred - longint'(tab.ing[layer].phi_low)) >>> tab.ing[layer].shift;
      best = -1;
      at_best = 0;
      foreach (lists[k][i]) begin
        longint dphi;
        longint dz;
        if (longint'(lists[k][i].bin) >= pb - longint'(tab.proj[k].bin_range)
            && longint'(lists[k][i].bin) <= pb + longint'(tab.proj[k].bin_range)) begin
          dphi = longint'(lists[k][i].phi) - phi_pred;
          dz   = longint'(lists[k][i].z) - z_pred;
          if (dphi < 0) dphi = -dphi;
          if (dz < 0) dz = -dz;
          if (dphi <= longint'(tab.proj[k].win_phi) && dz <= longint'(tab.proj[k].win_z)) begin
            if (best < 0 || dphi < best) begin
              best = dphi;
              at_best = 1;
            end else if (dphi == best) begin
              at_best++;
            end
          end
        end
      end
      if (at_best > 1) count++;
    end
    return count;
  endfunction

  // DIRECTED CASES
  // Layers of one hit a bin on every other bin, the even bins on the first
  // and last layer and the odd ones on the middle one, with a one-bin span
  function automatic void one_hit_case(input bit engine, input int count, inout lst_eng_tab_t tab,
                                       output hit_list_t layers[3]);
    plain_layers(engine, tab);
    for (int k = 0; k < 3; k++) begin
      int layer;
      layer = layer_index(engine, 3 + k);
      tab.ing[layer].phi_low = '0;
      tab.ing[layer].shift = 3'd2;
      tab.proj[k].bin_range = '0;
      tab.proj[k].win_phi = '1;
      tab.proj[k].win_z = '1;
      layers[k] = {};
      for (int i = 0; i < count; i++) begin
        lst_hit_t h;
        h.id  = hit_id_t'(i);
        h.bin = bin_t'(2 * i + k % 2);
        h.phi = phi_t'(4 * int'(h.bin) + 1);
        h.z   = z_t'(random_int(-100, 100));
        layers[k].push_back(h);
      end
    end
    tab.min_hits = 3'd3;
  endfunction

  // Spans that reach bin 0 or bin 511 by their last bin only, from
  // predicted bins -8 to -6 and 517 to 519 with a range of 7
  function automatic void span_edge_case(input bit engine, inout lst_eng_tab_t tab,
                                         output hit_list_t layers[3], output trip_queue_t trips);
    localparam int PREDICTED[6] = '{-8, -7, -6, 517, 518, 519};
    for (int k = 0; k < 3; k++) begin
      int layer;
      layer = layer_index(engine, 3 + k);
      tab.ing[layer].phi_low = phi_t'(100);
      tab.ing[layer].shift = 3'd2;
      tab.proj[k].pred.c_curv = '0;
      tab.proj[k].pred.c_phi0 = coef_t'(4096);
      tab.proj[k].pred.off_phi = '0;
      tab.proj[k].bin_range = 3'd7;
      tab.proj[k].win_phi = '1;
      tab.proj[k].win_z = '1;
      layers[k] = {};
      for (int i = 0; i < 8; i++) begin
        lst_hit_t h;
        h.id  = hit_id_t'(i);
        h.bin = (i < 4) ? bin_t'(i) : bin_t'(511 - (i - 4));
        h.phi = phi_t'(100 + 4 * int'(h.bin) + (i % 4));
        h.z   = '0;
        layers[k].push_back(h);
      end
    end
    tab.min_hits = 3'd4;
    trips = {};
    foreach (PREDICTED[i]) begin
      lst_trip_t t;
      t = random_trip(i, 0, 1'b1, 0, 10);
      t.par.curv = '0;
      t.par.phi0 = par_t'(100 + 4 * PREDICTED[i] + int'($urandom_range(3)));
      trips.push_back(t);
    end
  endfunction

  // Phi windows across bin 0 and the last bin, and predictions outside 16
  // bits whose low 16 bits would fall inside the layer. Layer window 1000,
  // shift 3, range 2, and a phi window of 20, 4 and 40 strips per layer.
  // The first triplet spans bin_count -1 to 3 and keeps the hit at strip 1004 in
  // bin 0.
  function automatic void window_edge_case(input bit engine, inout lst_eng_tab_t tab,
                                           output hit_list_t layers[3], output trip_queue_t trips);
    localparam int STRIPS[5] = '{1004, 1029, 1040, 5080, 5095};
    localparam int PREDS[11] = '{
        1010,
        1010 + 65536,
        1010 - 65536,
        990,
        975,
        1022,
        1036,
        1050,
        5093,
        5104,
        5112
    };
    localparam int WINDOWS[3] = '{20, 4, 40};
    plain_layers(engine, tab);
    for (int k = 0; k < 3; k++) begin
      int layer;
      layer = layer_index(engine, 3 + k);
      tab.ing[layer].phi_low = phi_t'(1000);
      tab.ing[layer].shift = 3'd3;
      tab.proj[k].bin_range = 3'd2;
      tab.proj[k].win_phi = phi_t'(WINDOWS[k]);
      tab.proj[k].win_z = '1;
      layers[k] = {};
      foreach (STRIPS[i]) begin
        lst_hit_t h;
        h.id  = hit_id_t'(i);
        h.phi = phi_t'(STRIPS[i]);
        h.bin = bin_t'((STRIPS[i] - 1000) >> 3);
        h.z   = '0;
        layers[k].push_back(h);
      end
    end
    tab.min_hits = 3'd3;
    trips = {};
    foreach (PREDS[i]) trips.push_back(plain_trip(i, PREDS[i]));
  endfunction

  // Each triplet reads three responses of two hits on one layer and one hit
  // on the other two, the long layer taking turns from way to way. Triplet
  // i goes to way i mod ways.
  function automatic void decoupled_case(input bit engine, input int ways, input int count,
                                         inout lst_eng_tab_t tab, output hit_list_t layers[3],
                                         output trip_queue_t trips);
    localparam int GROUPS = 16;
    plain_layers(engine, tab);
    for (int k = 0; k < 3; k++) begin
      int layer;
      int id;
      layer = layer_index(engine, 3 + k);
      tab.ing[layer].phi_low = '0;
      tab.ing[layer].shift = 3'd2;
      tab.proj[k].bin_range = 3'd1;
      tab.proj[k].win_phi = '1;
      tab.proj[k].win_z = '1;
      layers[k] = {};
      id = 0;
      for (int g = 0; g < GROUPS; g++) begin
        for (int long_layer = 0; long_layer < 3; long_layer++) begin
          int base;
          base = 24 * g + 8 * long_layer + 4;
          for (int i = 0; i < ((long_layer == k) ? 6 : 1); i++) begin
            lst_hit_t h;
            h.id  = hit_id_t'(id);
            h.bin = bin_t'((long_layer == k && i % 2 == 0) ? base - 1 : base);
            h.phi = phi_t'(4 * int'(h.bin) + random_int(0, 3));
            h.z   = z_t'(random_int(-100, 100));
            layers[k].push_back(h);
            id++;
          end
        end
      end
    end
    tab.min_hits = 3'd3;
    trips = {};
    for (int i = 0; i < count; i++) begin
      int base;
      base = 24 * random_int(0, GROUPS - 1) + 8 * ((i / ways) % 3) + 4;
      trips.push_back(plain_trip(i, 4 * base + 1));
    end
  endfunction

endpackage
