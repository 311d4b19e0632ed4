#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <vector>

#include "mtr_model.h"

using namespace mtr;

// BER of four detectors at one SNR point.
struct Point {
  double snr_db;
  double ber[4];
};

enum Path : int { ADMM_FIXED = 0, ADMM_DOUBLE = 1, MMSE_FIXED = 2, MMSE_DOUBLE = 3 };
static const char* const kNames[4] = {"ADMM fixed", "ADMM double", "MMSE fixed", "MMSE double"};

// SNR in dB where the BER curve falls through the target, by linear interpolation of log10(BER).
static double crossing(const std::vector<Point>& pts, int path, double target) {
  for (size_t i = 1; i < pts.size(); ++i) {
    const double b0 = pts[i - 1].ber[path];
    const double b1 = pts[i].ber[path];
    if (b0 >= target && b1 < target && b1 > 0) {
      const double t = (std::log10(b0) - std::log10(target)) / (std::log10(b0) - std::log10(b1));
      return pts[i - 1].snr_db + t * (pts[i].snr_db - pts[i - 1].snr_db);
    }
  }
  return NAN;
}

// Uncoded 64-QAM BER of fixed-point ADMM at K = 3 against double ADMM and against MMSE, same channels and noise.
int main(int argc, char** argv) {
  const int channels = argc > 1 ? std::atoi(argv[1]) : 2000;
  const int vectors = 12;
  const int iterations = 3;
  const double amplitude = 1000.0;
  const double target_ber = 1e-3;
  const double max_gap_db = 0.3;
  const uint16_t llr_scale = 0x200;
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

  // The channels of the symbol-error measurement: the first draw of each seed.
  std::vector<CMat> h(channels);
  std::vector<DMat> hd(channels);
  for (int c = 0; c < channels; ++c) {
    Rng rng(0x5EED0000u + static_cast<uint64_t>(c));
    h[c] = quantize16(rayleigh(rng, sz.ant, sz.lay), amplitude);
    hd[c].resize(h[c].size());
    for (size_t i = 0; i < h[c].size(); ++i)
      hd[c][i] = CDouble(static_cast<double>(h[c][i].re), static_cast<double>(h[c][i].im));
  }

  std::vector<Point> pts;
  const double bits = static_cast<double>(channels) * vectors * sz.lay * q;
  for (double snr = 3.0; snr <= 8.0; snr += 1.0) {
    const double noise_var = amplitude * amplitude * std::pow(10.0, -snr / 10.0);
    cfg.rho = static_cast<uint32_t>(std::lround(noise_var));
    double errors[4] = {0, 0, 0, 0};
    for (int c = 0; c < channels; ++c) {
      Rng rng(0xAD770000u + static_cast<uint64_t>(c) * 131 + static_cast<uint64_t>(snr + 10) * 7919);

      est.kind = KIND_ADMM;
      const Record admm_rec = est_job(sz, est, cfg, {h[c]}).records[0];
      const Header admm_hdr = header_unpack(sz, admm_rec.words[0]);
      const std::vector<DemapLayer> admm_params = demap_params(sz, admm_hdr, llr_scale);
      const TileSet tile = tile_set(sz, admm_rec);
      est.kind = KIND_MMSE;
      const Record mmse_rec = est_job(sz, est, cfg, {h[c]}).records[0];
      const std::vector<DemapLayer> mmse_params = demap_params(sz, header_unpack(sz, mmse_rec.words[0]), llr_scale);

      const double rho = static_cast<double>(cfg.rho);
      const AdmmDoubleFilter admm_ref = admm_filter_double(sz, hd[c], est.mask, sz.lay, rho);
      const DoubleFilter admm_demap = admm_demap_filter(sz, admm_ref);
      const DoubleFilter mmse_ref = mmse_double(sz, hd[c], est.mask, sz.lay, rho);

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
          for (int l = 0; l < sz.lay; ++l) t += hd[c][a * sz.lay + l] * s[l];
          y[a] = CInt{saturate(std::llround(t.real()), 16), saturate(std::llround(t.imag()), 16)};
          yd[a] = CDouble(static_cast<double>(y[a].re), static_cast<double>(y[a].im));
        }

        const CVec m = apply(sz, admm_rec, y, sz.lay);
        const CVec x = admm_iterate(sz, tile, m, admm_hdr.beta, MOD_QAM64, iterations).out;
        const std::vector<int> llr_admm = demap_op(admm_params, x, MOD_QAM64, sz.lay);
        const AdmmDoubleResult xd = admm_double(sz, admm_ref, yd, MOD_QAM64, iterations, 1.0);
        const std::vector<double> llr_admm_d = demap_double(xd.out, admm_demap, sz.lay, MOD_QAM64);
        const std::vector<int> llr_mmse = demap_op(mmse_params, apply(sz, mmse_rec, y, sz.lay), MOD_QAM64, sz.lay);
        const std::vector<double> llr_mmse_d =
            demap_double(apply_double(sz, mmse_ref.w, yd, sz.lay), mmse_ref, sz.lay, MOD_QAM64);

        for (int l = 0; l < sz.lay; ++l)
          for (int b = 0; b < q; ++b) {
            const bool one = (labels[l] >> b) & 1u;
            const int j = l * q + b;
            // A zero LLR carries no decision and counts as half an error.
            errors[ADMM_FIXED] += llr_admm[j] == 0 ? 0.5 : ((llr_admm[j] < 0) != one ? 1.0 : 0.0);
            errors[MMSE_FIXED] += llr_mmse[j] == 0 ? 0.5 : ((llr_mmse[j] < 0) != one ? 1.0 : 0.0);
            errors[ADMM_DOUBLE] += (llr_admm_d[j] < 0) != one ? 1.0 : 0.0;
            errors[MMSE_DOUBLE] += (llr_mmse_d[j] < 0) != one ? 1.0 : 0.0;
          }
      }
    }
    Point p{snr, {}};
    for (int k = 0; k < 4; ++k) p.ber[k] = errors[k] / bits;
    pts.push_back(p);
    std::printf("  SNR %4.1f dB: BER ADMM fixed %.3e, double %.3e; MMSE fixed %.3e, double %.3e\n", snr,
                p.ber[ADMM_FIXED], p.ber[ADMM_DOUBLE], p.ber[MMSE_FIXED], p.ber[MMSE_DOUBLE]);
  }

  double at[4];
  for (int k = 0; k < 4; ++k) {
    at[k] = crossing(pts, k, target_ber);
    std::printf("  %s reaches 1e-3 at %.2f dB\n", kNames[k], at[k]);
  }
  const double gap = at[ADMM_FIXED] - at[ADMM_DOUBLE];
  std::printf("  ADMM K = %d against MMSE: %+.2f dB fixed, %+.2f dB double (negative is a gain)\n", iterations,
              at[ADMM_FIXED] - at[MMSE_FIXED], at[ADMM_DOUBLE] - at[MMSE_DOUBLE]);
  const bool ok = std::isfinite(gap) && std::fabs(gap) <= max_gap_db;
  std::printf("%s accuracy ADMM K = %d 64-QAM uncoded BER 1e-3 at %.2f dB fixed, %.2f dB double, gap %.2f dB "
              "(criterion within 0.3 dB), %d channels, %.0f bits per SNR point\n",
              ok ? "PASS" : "FAIL", iterations, at[ADMM_FIXED], at[ADMM_DOUBLE], gap, channels, bits);
  return ok ? 0 : 1;
}
