// Process seeding from +SEED

  // Each process draws from a generator of its own, and $urandom(seed) in
  // one process does not reseed another. Every process that draws therefore
  // calls seed_process with a stream number of its own before its first
  // draw, and gets the same values for a seed whatever the others draw.
  bit seed_stream_done[8];

  function automatic void seed_process(input int stream);
    int base;
    if (seed_stream_done[stream]) return;
    if (!$value$plusargs("SEED=%d", base)) base = 1;
    process::self().srandom(base ^ (stream << 24));
    seed_stream_done[stream] = 1'b1;
  endfunction
