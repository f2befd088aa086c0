// Demapper model

// Hard decisions of the modulation mapper's constellation, counted in bits
class rfl_demapper;
  real point_re[int][$];
  real point_im[int][$];
  bit [5:0] point_bits[int][$];
  longint unsigned bits_total = 0;
  longint unsigned bit_errors = 0;

  function void prepare(int qm);
    real re, im;
    if (point_re.exists(qm)) return;
    for (int b = 0; b < (1 << qm); b++) begin
      rfl_qam(qm, 6'(b), re, im);
      point_re[qm].push_back(re);
      point_im[qm].push_back(im);
      point_bits[qm].push_back(6'(b));
    end
  endfunction

  function bit [5:0] decide(int qm, real re, real im);
    real best = 1.0e30, d;
    int index = 0;
    prepare(qm);
    foreach (point_re[qm][i]) begin
      d = (re - point_re[qm][i]) ** 2 + (im - point_im[qm][i]) ** 2;
      if (d < best) begin
        best = d;
        index = i;
      end
    end
    return point_bits[qm][index];
  endfunction

  // Count the bit errors of one received element against the sent one
  function void add(int qm, real tx_re, real tx_im, real rx_re, real rx_im);
    bit [5:0] sent = decide(qm, tx_re, tx_im);
    bit [5:0] got = decide(qm, rx_re, rx_im);
    bits_total += qm;
    for (int i = 0; i < qm; i++) if (sent[i] != got[i]) bit_errors++;
  endfunction

  function real ber();
    return (bits_total == 0) ? 0.0 : real'(bit_errors) / real'(bits_total);
  endfunction
endclass
