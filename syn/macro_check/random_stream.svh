// own xorshift stream, so that both branches see the same stimulus whatever else
// draws from $urandom; included in a module that has a Width parameter
int unsigned rng_state;

function automatic int unsigned next_random();
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 17;
  rng_state ^= rng_state << 5;
  return rng_state;
endfunction

function automatic int unsigned random_below(input int unsigned limit);
  return next_random() % limit;
endfunction

function automatic logic [Width-1:0] random_word();
  logic [127:0] bits;
  bits = {next_random(), next_random(), next_random(), next_random()};
  return bits[Width-1:0];
endfunction
