module tb_ldpc_pkg;
  import bfec_pkg::*;
  import bfec_ldpc_pkg::*;

  localparam int unsigned MIN_RUN = 10;
  localparam int unsigned RUN_UNSAT_MIN = 8;  // checks that every run of MIN_RUN must fail
  localparam int unsigned MIN_GIRTH = 6;
  localparam int unsigned ENCODE_TRIALS = 2000;
  localparam int unsigned NODES = INNER_M + INNER_N;  // checks first, then line positions
  localparam int unsigned MAX_DEGREE = ROW_WEIGHT;

  typedef logic [INNER_N-1:0] row_t;
  typedef logic [INNER_M-1:0] column_t;

  row_t h_row[INNER_M];
  int unsigned checks;
  int unsigned errors;

  function automatic void expect_true(input bit condition, input string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s", text);
    end
  endfunction

  // PARITY-CHECK MATRIX FROM SHIFTS AND LINE ORDER
  function automatic void build_h();
    for (int i = 0; i < INNER_M; i++) begin
      h_row[i] = '0;
      h_row[i][PARITY_LINE+i] = 1'b1;
    end
    for (int k = 0; k < INNER_K; k++) begin
      int unsigned circ;
      int unsigned offset;
      circ   = info_circ(k);
      offset = info_offset(k);
      for (int i = 0; i < INNER_M; i++) begin
        if (offset == (i + SHIFT_A[circ]) % Z || offset == (i + SHIFT_A[circ] + SHIFT_D[circ]) % Z)
          h_row[i][info_line(k)] = 1'b1;
      end
    end
  endfunction

  function automatic column_t h_column(input int unsigned line);
    column_t column;
    for (int i = 0; i < INNER_M; i++) column[i] = h_row[i][line];
    return column;
  endfunction

  // INDEX MAPS AND SLOT TABLE
  task automatic check_maps();
    int unsigned hits[INNER_N];
    foreach (hits[p]) hits[p] = 0;
    for (int k = 0; k < INNER_K; k++) begin
      expect_true(info_index(info_circ(k), info_offset(k)) == k, $sformatf(
                  "info_index of bit %0d", k));
      hits[info_line(k)]++;
    end
    for (int i = 0; i < INNER_M; i++) hits[PARITY_LINE+i]++;
    foreach (hits[p])
      expect_true(hits[p] == 1, $sformatf("line position %0d used %0d times", p, hits[p]));

    for (int i = 0; i < INNER_M; i++) begin
      row_t slots;
      slots = '0;
      for (int s = 0; s < ROW_WEIGHT - 1; s++) slots[info_line(check_info(i, s))] = 1'b1;
      slots[PARITY_LINE+i] = 1'b1;
      expect_true(slots == h_row[i], $sformatf("slots of check %0d differ from its row of H", i));
      expect_true($countones(h_row[i]) == ROW_WEIGHT, $sformatf("check %0d weight", i));
    end
  endtask

  // LAYERS
  task automatic check_layers();
    for (int k = 0; k < INNER_K; k++) begin
      column_t column;
      int unsigned even;
      int unsigned odd;
      column = h_column(info_line(k));
      even = 0;
      odd = 0;
      for (int i = 0; i < INNER_M; i++) begin
        if (column[i]) begin
          if (i % LAYERS == 0) even++;
          else odd++;
        end
      end
      expect_true(even == 1 && odd == 1, $sformatf(
                  "bit %0d in %0d even and %0d odd checks", k, even, odd));
    end
  endtask

  // GIRTH
  // A breadth-first search from every node; a non-tree edge closes a cycle through the root
  // of length at most depth(u) + depth(v) + 1, and the minimum over all roots is the girth.
  function automatic int unsigned girth();
    int unsigned degree[NODES];
    int unsigned neighbour[NODES][MAX_DEGREE];
    int unsigned best;

    foreach (degree[n]) degree[n] = 0;
    for (int i = 0; i < INNER_M; i++) begin
      for (int p = 0; p < INNER_N; p++) begin
        if (h_row[i][p]) begin
          neighbour[i][degree[i]++] = INNER_M + p;
          neighbour[INNER_M+p][degree[INNER_M+p]++] = i;
        end
      end
    end

    best = NODES + 1;
    for (int root = 0; root < NODES; root++) begin
      int depth[NODES];
      int parent[NODES];
      int unsigned queue[NODES];
      int unsigned head;
      int unsigned tail;

      foreach (depth[n]) depth[n] = -1;
      depth[root] = 0;
      parent[root] = -1;
      queue[0] = root;
      head = 0;
      tail = 1;
      while (head < tail) begin
        int unsigned u;
        u = queue[head++];
        for (int e = 0; e < degree[u]; e++) begin
          int unsigned v;
          v = neighbour[u][e];
          if (depth[v] < 0) begin
            depth[v] = depth[u] + 1;
            parent[v] = u;
            queue[tail++] = v;
          end else if (parent[u] != int'(v)) begin
            if (depth[u] + depth[v] + 1 < best) best = depth[u] + depth[v] + 1;
          end
        end
      end
    end
    return best;
  endfunction

  // RANK OVER GF(2)
  function automatic int unsigned rank();
    row_t rows[INNER_M];
    int unsigned found;
    rows  = h_row;
    found = 0;
    for (int p = 0; p < INNER_N && found < INNER_M; p++) begin
      int pivot;
      pivot = -1;
      for (int i = found; i < INNER_M; i++) begin
        if (pivot < 0 && rows[i][p]) pivot = i;
      end
      if (pivot >= 0) begin
        row_t swap;
        swap = rows[found];
        rows[found] = rows[pivot];
        rows[pivot] = swap;
        for (int i = 0; i < INNER_M; i++) begin
          if (i != found && rows[i][p]) rows[i] ^= rows[found];
        end
        found++;
      end
    end
    return found;
  endfunction

  // ENCODING
  task automatic check_encoding();
    for (int trial = 0; trial < ENCODE_TRIALS; trial++) begin
      logic [INNER_K-1:0] info;
      row_t line;
      column_t syndrome;

      for (int k = 0; k < INNER_K; k++) info[k] = 1'($urandom_range(1));
      line = '0;
      for (int k = 0; k < INNER_K; k++) line[info_line(k)] = info[k];
      for (int i = 0; i < INNER_M; i++) begin
        logic parity;
        parity = 1'b0;
        for (int s = 0; s < ROW_WEIGHT - 1; s++) parity ^= info[check_info(i, s)];
        line[PARITY_LINE+i] = parity;
      end
      for (int i = 0; i < INNER_M; i++) syndrome[i] = ^(h_row[i] & line);
      expect_true(syndrome == '0, $sformatf("trial %0d: syndrome %h", trial, syndrome));
    end
  endtask

  // BURSTS
  // The syndrome of an inverted run is the XOR of its columns, taken from prefix sums.
  function automatic int unsigned burst_floor(
      output int unsigned worst_first, output int unsigned worst_last, output int unsigned runs);
    column_t prefix[INNER_N+1];
    int unsigned floor_unsat;

    prefix[0] = '0;
    for (int p = 0; p < INNER_N; p++) prefix[p+1] = prefix[p] ^ h_column(p);

    floor_unsat = INNER_M + 1;
    runs = 0;
    for (int first = 0; first < INNER_N; first++) begin
      for (int last = first + MIN_RUN - 1; last < INNER_N; last++) begin
        int unsigned unsat;
        unsat = $countones(prefix[last+1] ^ prefix[first]);
        runs++;
        if (unsat < floor_unsat) begin
          floor_unsat = unsat;
          worst_first = first;
          worst_last  = last;
        end
      end
    end
    return floor_unsat;
  endfunction

  initial begin
    int unsigned girth_found;
    int unsigned rank_found;
    int unsigned floor_unsat;
    int unsigned worst_first;
    int unsigned worst_last;
    int unsigned runs;
    column_t all_inverted;

    build_h();
    check_maps();
    check_layers();

    girth_found = girth();
    $display("girth %0d", girth_found);
    expect_true(girth_found >= MIN_GIRTH && girth_found <= NODES, $sformatf("girth %0d", girth_found
                ));

    rank_found = rank();
    $display("rank %0d", rank_found);
    expect_true(rank_found == INNER_M, $sformatf("rank %0d", rank_found));

    check_encoding();

    floor_unsat = burst_floor(worst_first, worst_last, runs);
    $display(
        "runs of %0d or more inverted positions: %0d runs, at least %0d unsatisfied (%0d..%0d)",
        MIN_RUN, runs, floor_unsat, worst_first, worst_last);
    expect_true(runs == (INNER_N - MIN_RUN + 1) * (INNER_N - MIN_RUN + 2) / 2, "run count");
    expect_true(floor_unsat >= RUN_UNSAT_MIN, $sformatf(
                "a run leaves only %0d unsatisfied", floor_unsat));

    all_inverted = '0;
    for (int p = 0; p < INNER_N; p++) all_inverted ^= h_column(p);
    expect_true(all_inverted == '1, "whole codeword inverted");

    if (errors == 0) $display("TEST PASSED: %0d checks", checks);
    else $fatal(1, "TEST FAILED: %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
