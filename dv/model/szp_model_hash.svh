// Hash table rows

class szp_model_hash;
  typedef logic [31:0] word_t;

  static function word_t rotl(word_t x, int n);
    return (x << n) | (x >> (32 - n));
  endfunction

  static function word_t spread(word_t x, int a, int b, int c);
    x = x ^ (x << a);
    x = x ^ (x >> b);
    return x ^ (x << c);
  endfunction

  static function word_t round(word_t x, int l, int h, int a, int b);
    x = x ^ (~rotl(x, l) & rotl(x, h));
    x = x ^ (x << a);
    return x ^ (x >> b);
  endfunction

  static function word_t h0(logic [95:0] key);
    word_t m = spread(key[31:0] ^ 32'h9E3779B9, 13, 17, 5) ^
        rotl(spread(key[63:32] ^ 32'h7F4A7C15, 7, 9, 8), 11) ^
        rotl(spread(key[95:64] ^ 32'h94D049BB, 5, 13, 11), 22);
    return round(round(round(m, 1, 2, 13, 17), 5, 9, 5, 16), 3, 14, 7, 11);
  endfunction

  static function word_t h1(logic [95:0] key);
    word_t m = rotl(spread(key[31:0] ^ 32'h85EBCA6B, 7, 9, 8), 16) ^
        rotl(spread(key[63:32] ^ 32'hC2B2AE35, 5, 13, 11), 3) ^
        rotl(spread(key[95:64] ^ 32'h27D4EB2F, 13, 17, 5), 27);
    return round(round(round(m, 2, 7, 7, 9), 1, 11, 8, 13), 4, 13, 5, 16);
  endfunction

  // Row of a way, for a table of rows rows per way
  static function int row(logic [95:0] key, int way, int rows);
    word_t hash = way == 0 ? h0(key) : h1(key);
    return int'(hash & word_t'(rows - 1));
  endfunction

  static function logic [95:0] coid_key(int session, u64_t coid);
    return {32'(session), coid};
  endfunction

  static function logic [95:0] pair_key(int account, u64_t instrument);
    return {32'd0, 32'(account), instrument[31:0]};
  endfunction

  // Whether two keys share the row of either way
  static function bit share(logic [95:0] first, logic [95:0] second, int rows);
    return row(first, 0, rows) == row(second, 0, rows) || row(first, 1, rows) == row(second, 1, rows);
  endfunction

  // Check the functions against the values the specification gives
  static function bit self_check();
    bit good = 1;
    good &= h0(96'd1) == 32'h0F66CE68 && h1(96'd1) == 32'h3D5CA4A6;
    good &= h0(96'h12345678) == 32'h51AEFBEA && h1(96'h12345678) == 32'hEAB683AC;
    good &= h0(coid_key(2, 7)) == 32'hA36E3BB0 && h1(coid_key(2, 7)) == 32'h1C7E91F5;
    good &= h0(pair_key(3, 1000)) == 32'hAFC5BBE9 && h1(pair_key(3, 1000)) == 32'hBF27CDEC;
    return good;
  endfunction
endclass

// Keys of one hash table by row, to count the keys that share a row with another
class szp_model_rows;
  int rows;
  logic [95:0] by_row[2][int][$];

  function new(int rows);
    this.rows = rows;
  endfunction

  function void clear();
    by_row[0].delete();
    by_row[1].delete();
  endfunction

  function void add(logic [95:0] key);
    for (int way = 0; way < 2; way++) by_row[way][szp_model_hash::row(key, way, rows)].push_back(key);
  endfunction

  function void remove(logic [95:0] key);
    for (int way = 0; way < 2; way++) begin
      int row = szp_model_hash::row(key, way, rows);
      int found[$];
      if (!by_row[way].exists(row)) continue;
      found = by_row[way][row].find_first_index(x) with (x == key);
      if (found.size() != 0) by_row[way][row].delete(found[0]);
    end
  endfunction

  // Other keys in the row of either way
  function int sharing(logic [95:0] key);
    int row0 = szp_model_hash::row(key, 0, rows);
    int row1 = szp_model_hash::row(key, 1, rows);
    int count = 0;
    if (by_row[0].exists(row0)) foreach (by_row[0][row0][k]) if (by_row[0][row0][k] != key) count++;
    if (by_row[1].exists(row1)) begin
      foreach (by_row[1][row1][k]) begin
        logic [95:0] other = by_row[1][row1][k];
        if (other != key && szp_model_hash::row(other, 0, rows) != row0) count++;
      end
    end
    return count;
  endfunction

  // Other keys in both rows, which have no place but those rows and the stash
  function int sharing_both(logic [95:0] key);
    int row0 = szp_model_hash::row(key, 0, rows);
    int row1 = szp_model_hash::row(key, 1, rows);
    int count = 0;
    if (!by_row[0].exists(row0)) return 0;
    foreach (by_row[0][row0][k]) begin
      logic [95:0] other = by_row[0][row0][k];
      if (other != key && szp_model_hash::row(other, 1, rows) == row1) count++;
    end
    return count;
  endfunction
endclass
