#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "mtr_model.h"

using namespace mtr;

struct Point {
  double snr_db;
  double fixed;
  double dbl;
};

// SNR in dB where the BER curve falls through the target, by linear interpolation of log10(BER).
static double crossing(const std::vector<Point>& pts, bool use_fixed, double target) {
  for (size_t i = 1; i < pts.size(); ++i) {
    const double b0 = use_fixed ? pts[i - 1].fixed : pts[i - 1].dbl;
    const double b1 = use_fixed ? pts[i].fixed : pts[i].dbl;
    if (b0 >= target && b1 < target && b1 > 0) {
      const double t = (std::log10(b0) - std::log10(target)) / (std::log10(b0) - std::log10(b1));
      return pts[i - 1].snr_db + t * (pts[i].snr_db - pts[i - 1].snr_db);
    }
  }
  return NAN;
}

// Uncoded 64-QAM BER of the bit-accurate path against the double path on the same channels and noise.
int main(int argc, char** argv) {
  const int channels = argc > 1 ? std::atoi(argv[1]) : 1000;
  const int vectors = 12;
  const double amplitude = 1000.0;
  const double target_ber = 1e-3;
  const double max_gap_db = 0.3;
  const uint16_t llr_scale = 0x200;   // S = 2.0
  const int q = mod_bits(MOD_QAM64);
  Sizes sz = full_sizes();

  TenantCfg cfg;
  cfg.bundle = BUN_2;
  cfg.llr_scale = llr_scale;
  Desc est;
  est.type = JOB_EST;
  est.prb0 = 0;
  est.nprb = 1;
  est.layers = sz.lay;
  est.mask = 0xF;

  std::vector<Point> pts;
  const double bits = static_cast<double>(channels) * vectors * sz.lay * q;
  for (double snr = 0.0; snr <= 8.0; snr += 1.0) {
    const double noise_var = amplitude * amplitude * std::pow(10.0, -snr / 10.0);
    double err_fixed = 0, err_double = 0;
    for (int c = 0; c < channels; ++c) {
      Rng rng(0xBE70000u + static_cast<uint64_t>(c) * 131 + static_cast<uint64_t>(snr + 10) * 7919);
      const CMat h = quantize16(rayleigh(rng, sz.ant, sz.lay), amplitude);
      DMat hd(h.size());
      for (size_t i = 0; i < h.size(); ++i) hd[i] = CDouble(static_cast<double>(h[i].re), static_cast<double>(h[i].im));
      cfg.rho = static_cast<uint32_t>(std::lround(noise_var));
      const Bank bank = est_job(sz, est, cfg, {h});
      const Record& rec = bank.records[0];
      const Header hdr = header_unpack(sz, rec.words[0]);
      const std::vector<DemapLayer> params = demap_params(sz, hdr, llr_scale);
      const DoubleFilter ref = mmse_double(sz, hd, est.mask, sz.lay, static_cast<double>(cfg.rho));

      for (int v = 0; v < vectors; ++v) {
        std::vector<unsigned> labels(sz.lay);
        DVec s(sz.lay);
        for (int l = 0; l < sz.lay; ++l) {
          labels[l] = static_cast<unsigned>(rng.below(1 << q));
          s[l] = qam_point(MOD_QAM64, labels[l]);
        }
        const DVec n = noise(rng, sz.ant, noise_var);
        CVec y(sz.ant);
        DVec yd(sz.ant);
        for (int a = 0; a < sz.ant; ++a) {
          CDouble t = n[a];
          for (int l = 0; l < sz.lay; ++l) t += hd[a * sz.lay + l] * s[l];
          y[a] = CInt{saturate(std::llround(t.real()), 16), saturate(std::llround(t.imag()), 16)};
          yd[a] = CDouble(static_cast<double>(y[a].re), static_cast<double>(y[a].im));
        }
        const std::vector<int> llr = demap_op(params, apply(sz, rec, y, sz.lay), MOD_QAM64, sz.lay);
        const std::vector<double> llr_d = demap_double(apply_double(sz, ref.w, yd, sz.lay), ref, sz.lay, MOD_QAM64);
        for (int l = 0; l < sz.lay; ++l)
          for (int b = 0; b < q; ++b) {
            const bool one = (labels[l] >> b) & 1u;
            const int lf = llr[l * q + b];
            // A zero LLR carries no decision and counts as half an error.
            err_fixed += lf == 0 ? 0.5 : ((lf < 0) != one ? 1.0 : 0.0);
            err_double += (llr_d[l * q + b] < 0) != one ? 1.0 : 0.0;
          }
      }
    }
    pts.push_back(Point{snr, err_fixed / bits, err_double / bits});
    std::printf("  SNR %5.1f dB: BER fixed %.3e, double %.3e\n", snr, err_fixed / bits, err_double / bits);
  }

  const double snr_fixed = crossing(pts, true, target_ber);
  const double snr_double = crossing(pts, false, target_ber);
  const double gap = snr_fixed - snr_double;
  const bool ok = std::isfinite(gap) && std::fabs(gap) <= max_gap_db;
  std::printf("%s accuracy 64-QAM uncoded BER 1e-3 at %.2f dB fixed, %.2f dB double, gap %.2f dB "
              "(target within 0.3 dB), %.0f bits per SNR point, SNR per antenna and layer\n",
              ok ? "PASS" : "FAIL", snr_fixed, snr_double, gap, bits);
  return ok ? 0 : 1;
}
