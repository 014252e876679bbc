package wk_sched_ref_pkg;

  localparam int N = 9;
  localparam int ITERATIONS = 4;
  localparam int NONE = -1;

  typedef int weights_t[N][N];
  typedef int match_t[N];
  typedef int perms_t[ITERATIONS][N];

  // statistics read by the tests
  int ref_tied_cycles;
  int ref_split_cycles;
  int ref_equal_edges;

  function automatic void clear_match(output match_t match);
    for (int i = 0; i < N; i++) match[i] = NONE;
  endfunction

  function automatic bit is_partial_permutation(input match_t match);
    bit used[N];
    for (int j = 0; j < N; j++) used[j] = 0;
    for (int i = 0; i < N; i++) begin
      if (match[i] == NONE) continue;
      if (match[i] < 0 || match[i] >= N || used[match[i]]) return 0;
      used[match[i]] = 1;
    end
    return 1;
  endfunction

  function automatic bit is_permutation(input match_t order);
    for (int i = 0; i < N; i++) if (order[i] == NONE) return 0;
    return is_partial_permutation(order);
  endfunction

  // weights of the draw saturate at 7, and each iteration takes one cell off
  // the edges of the matching it subtracts
  localparam int DRAW_MAX = 7;

  function automatic int draw_weight(input weights_t weight, input match_t taken, input int i,
                                     input int j);
    int value;
    value = weight[i][j] > DRAW_MAX ? DRAW_MAX : weight[i][j];
    if (taken[i] == j && value > 0) value--;
    return value;
  endfunction

  // input i prefers the output at its own position in the permutation, then
  // the following positions
  function automatic int distance(input int position[N], input int i, input int j);
    return (position[j] - i + N) % N;
  endfunction

  // one request and grant round over the live edges between unmarked ports
  function automatic void draw(input int order[N], input int value[N][N], input bit in_marked[N],
                               input bit out_marked[N], output match_t edge_out);
    int position[N];
    int request [N];

    for (int q = 0; q < N; q++) position[order[q]] = q;
    for (int i = 0; i < N; i++) begin
      request[i] = NONE;
      if (in_marked[i]) continue;
      for (int j = 0; j < N; j++) begin
        if (out_marked[j] || value[i][j] == 0) continue;
        if (request[i] == NONE || value[i][j] > value[i][request[i]] ||
            (value[i][j] == value[i][request[i]] &&
             distance(
                position, i, j
            ) < distance(
                position, i, request[i]
            ))) begin
          request[i] = j;
        end
      end
    end

    clear_match(edge_out);
    for (int j = 0; j < N; j++) begin
      int winner;
      winner = NONE;
      for (int i = 0; i < N; i++) begin
        if (request[i] != j) continue;
        if (winner == NONE || value[i][j] > value[winner][j] ||
            (value[i][j] == value[winner][j] &&
             distance(
                position, i, j
            ) < distance(
                position, winner, j
            ))) begin
          winner = i;
        end
      end
      if (winner != NONE) edge_out[winner] = j;
    end
  endfunction

  // Four weighted draws. Iteration 1 takes the edges of M(t-1) off, iterations
  // 2 to 4 the merged S(t-1). Iterations 1 to 3 keep
  // the minimal heaviest half of what they draw, iteration 4 keeps all.
  function automatic void retain(input perms_t perm, input weights_t weight, input match_t estimate,
                                 input match_t merged, output match_t match, output perms_t draws);
    bit in_marked[N];
    bit out_marked[N];
    bit keep[N];
    int edge_out[N];
    int edge_weight[N];
    int value[N][N];

    clear_match(match);
    for (int i = 0; i < N; i++) begin
      in_marked[i]  = 0;
      out_marked[i] = 0;
    end

    for (int k = 0; k < ITERATIONS; k++) begin
      int total;

      for (int i = 0; i < N; i++) begin
        for (int j = 0; j < N; j++)
        value[i][j] = draw_weight(weight, k == 0 ? estimate : merged, i, j);
      end
      draw(perm[k], value, in_marked, out_marked, edge_out);
      draws[k] = edge_out;
      total = 0;
      for (int i = 0; i < N; i++) begin
        edge_weight[i] = edge_out[i] == NONE ? 0 : value[i][edge_out[i]];
        total += edge_weight[i];
      end

      for (int a = 0; a < N; a++) begin
        int heavier;
        keep[a] = 0;
        if (edge_out[a] == NONE) continue;
        if (k == ITERATIONS - 1) begin
          keep[a] = 1;
          continue;
        end
        heavier = 0;
        for (int b = 0; b < N; b++) begin
          if (edge_out[b] == NONE || b == a) continue;
          if (edge_weight[b] == edge_weight[a]) ref_equal_edges++;
          if (edge_weight[b] > edge_weight[a] || (edge_weight[b] == edge_weight[a] && b < a)) begin
            heavier += edge_weight[b];
          end
        end
        keep[a] = 2 * heavier < total;
      end

      for (int a = 0; a < N; a++) begin
        if (!keep[a]) continue;
        match[a] = edge_out[a];
        in_marked[a] = 1;
        out_marked[edge_out[a]] = 1;
      end
    end
  endfunction

  // position of pair (i, j) in the fill order that starts at diagonal top
  function automatic int diagonal_rank(input int i, input int j, input int top);
    return (j - i - top + 2 * N) % N;
  endfunction

  // pair (i, j) is preferred to pair (k, m) that shares a port with it
  function automatic bit preferred(input weights_t weight, input int i, input int j, input int k,
                                   input int m, input int top);
    if (weight[i][j] != weight[k][m]) return weight[i][j] > weight[k][m];
    return diagonal_rank(i, j, top) < diagonal_rank(k, m, top);
  endfunction

  // the previous edge of input i and the random edge of input k share an
  // output, and both have non-zero weight
  function automatic bit joined(input match_t prev, input match_t random, input weights_t weight,
                                input int i, input int k);
    if (prev[i] == NONE || random[k] == NONE || prev[i] != random[k]) return 0;
    return weight[i][prev[i]] > 0 && weight[k][random[k]] > 0;
  endfunction

  // merge by components of the union, then one offer and accept round on the
  // heaviest requests and a fill along the wrapped diagonals
  function automatic void merge_fill(input match_t prev, input match_t random,
                                     input weights_t weight, input int top, output match_t merged,
                                     output match_t result);
    int label[N];
    bit in_used[N];
    bit out_used[N];
    int offer_to[N];

    // components: inputs whose edges of the two matchings share an output
    for (int i = 0; i < N; i++) label[i] = i;
    for (int pass = 0; pass < N; pass++) begin
      for (int i = 0; i < N; i++) begin
        for (int k = 0; k < N; k++) begin
          if (joined(prev, random, weight, i, k) || joined(prev, random, weight, k, i)) begin
            if (label[k] < label[i]) label[i] = label[k];
            else label[k] = label[i];
          end
        end
      end
    end

    clear_match(result);
    for (int start = 0; start < N; start++) begin
      int prev_sum;
      int random_sum;
      int members;
      bit take_random;
      bit differ;

      if (label[start] != start) continue;
      prev_sum = 0;
      random_sum = 0;
      members = 0;
      differ = 0;
      for (int i = 0; i < N; i++) begin
        if (label[i] != start) continue;
        members++;
        if (prev[i] != NONE) prev_sum += weight[i][prev[i]];
        if (random[i] != NONE) random_sum += weight[i][random[i]];
        if (prev[i] != random[i]) differ = 1;
      end

      take_random = random_sum > prev_sum;
      if (differ && random_sum == prev_sum) ref_tied_cycles++;
      if (members > 1) ref_split_cycles++;
      for (int i = 0; i < N; i++) begin
        int j;
        if (label[i] != start) continue;
        j = take_random ? random[i] : prev[i];
        if (j != NONE && weight[i][j] > 0) result[i] = j;
      end
    end

    merged = result;
    for (int k = 0; k < N; k++) begin
      in_used[k]  = result[k] != NONE;
      out_used[k] = 0;
    end
    for (int i = 0; i < N; i++) if (result[i] != NONE) out_used[result[i]] = 1;

    // every free output offers to its preferred free input
    for (int j = 0; j < N; j++) begin
      offer_to[j] = NONE;
      if (out_used[j]) continue;
      for (int i = 0; i < N; i++) begin
        if (in_used[i] || weight[i][j] == 0) continue;
        if (offer_to[j] == NONE || preferred(weight, i, j, offer_to[j], j, top)) offer_to[j] = i;
      end
    end

    // every input accepts its preferred offer
    for (int i = 0; i < N; i++) begin
      int best;
      best = NONE;
      for (int j = 0; j < N; j++) begin
        if (offer_to[j] != i) continue;
        if (best == NONE || preferred(weight, i, j, i, best, top)) best = j;
      end
      if (best != NONE) begin
        result[i] = best;
        in_used[i] = 1;
        out_used[best] = 1;
      end
    end

    for (int step = 0; step < N; step++) begin
      int diagonal;
      diagonal = (top + step) % N;
      for (int i = 0; i < N; i++) begin
        int j;
        j = (i + diagonal) % N;
        if (weight[i][j] > 0 && !in_used[i] && !out_used[j]) begin
          result[i]   = j;
          in_used[i]  = 1;
          out_used[j] = 1;
        end
      end
    end
  endfunction

endpackage
