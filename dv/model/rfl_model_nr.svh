// NR sequences and modulation of TS 38.211

// PSS d(n), n = 0 .. 126, section 7.4.2.2
function automatic void rfl_pss(int nid2, ref int d[]);
  bit x[127];
  int m;
  x[0] = 0; x[1] = 1; x[2] = 1; x[3] = 0; x[4] = 1; x[5] = 1; x[6] = 1;
  for (int i = 0; i < 120; i++) x[i + 7] = x[i + 4] ^ x[i];
  d = new[127];
  for (int n = 0; n < 127; n++) begin
    m = (n + 43 * nid2) % 127;
    d[n] = x[m] ? -1 : 1;
  end
endfunction

// SSS d(n), n = 0 .. 126, section 7.4.2.3
function automatic void rfl_sss(int nid1, int nid2, ref int d[]);
  bit x0[127];
  bit x1[127];
  int m0 = 15 * (nid1 / 112) + 5 * nid2;
  int m1 = nid1 % 112;
  for (int i = 0; i < 7; i++) begin
    x0[i] = (i == 0);
    x1[i] = (i == 0);
  end
  for (int i = 0; i < 120; i++) begin
    x0[i + 7] = x0[i + 4] ^ x0[i];
    x1[i + 7] = x1[i + 1] ^ x1[i];
  end
  d = new[127];
  for (int n = 0; n < 127; n++)
    d[n] = (x0[(n + m0) % 127] ? -1 : 1) * (x1[(n + m1) % 127] ? -1 : 1);
endfunction

// c_init of the PDSCH DMRS of the specification
function automatic bit [30:0] rfl_pdsch_dmrs_cinit(int slot, int sym, int nid, int nscid);
  longint unsigned value;
  value = (longint'(1) << 17) * (14 * slot + sym + 1) * (2 * nid + 1) + 2 * nid + nscid;
  return value[30:0];
endfunction

// c_init of the PDCCH DMRS, section 7.4.1.3.1
function automatic bit [30:0] rfl_pdcch_dmrs_cinit(int slot, int sym, int nid);
  longint unsigned value;
  value = (longint'(1) << 17) * (14 * slot + sym + 1) * (2 * nid + 1) + 2 * nid;
  return value[30:0];
endfunction

// c_init of the PBCH DMRS, section 7.4.1.4.1, with i_SSB-bar the SSB index
function automatic bit [30:0] rfl_pbch_dmrs_cinit(int cell_id, int issb);
  longint unsigned value;
  value = (longint'(1) << 11) * (issb + 1) * (cell_id / 4 + 1) + (longint'(1) << 6) * (issb + 1) +
          cell_id % 4;
  return value[30:0];
endfunction

// Modulation mapper of section 5.1 for 2, 4 or 6 bits, unit average power
function automatic void rfl_qam(int qm, bit [5:0] b, output real re, output real im);
  real si0 = b[0] ? -1.0 : 1.0;
  real si1 = b[1] ? -1.0 : 1.0;
  real si2 = b[2] ? -1.0 : 1.0;
  real si3 = b[3] ? -1.0 : 1.0;
  real si4 = b[4] ? -1.0 : 1.0;
  real si5 = b[5] ? -1.0 : 1.0;
  case (qm)
    4: begin
      re = si0 * (2.0 - si2) / $sqrt(10.0);
      im = si1 * (2.0 - si3) / $sqrt(10.0);
    end
    6: begin
      re = si0 * (4.0 - si2 * (2.0 - si4)) / $sqrt(42.0);
      im = si1 * (4.0 - si3 * (2.0 - si5)) / $sqrt(42.0);
    end
    default: begin
      re = si0 / $sqrt(2.0);
      im = si1 / $sqrt(2.0);
    end
  endcase
endfunction
