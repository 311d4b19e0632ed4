#include <cstdio>
#include <cstdlib>

#include "mtr_model.h"

using namespace mtr;

static void put_mat(const char* name, const DMat& m, int rows, int cols) {
  std::printf("%s %d %d\n", name, rows, cols);
  for (int i = 0; i < rows * cols; ++i) std::printf("%.17g %.17g\n", m[i].real(), m[i].imag());
}

static void put_int(const char* name, const CVec& v) {
  std::printf("%s %zu\n", name, v.size());
  for (const CInt& e : v) std::printf("%lld %lld\n", static_cast<long long>(e.re), static_cast<long long>(e.im));
}

static void put_vec(const char* name, const std::vector<double>& v, int n) {
  std::printf("%s %d\n", name, n);
  for (int i = 0; i < n; ++i) std::printf("%.17g\n", v[i]);
}

// Writes the double path of seeded cases and the model's constellations for the Python cross-checks.
int main(int argc, char** argv) {
  const int cases = argc > 1 ? std::atoi(argv[1]) : 20;
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  Rng rng(seed);
  for (int c = 0; c < cases; ++c) {
    Sizes sz = c % 4 == 3 ? layout_sizes() : full_sizes();
    unsigned mask = c % 3 == 0 ? 0xF : 1 + rng.below(15);
    int antennas = 0;
    for (int k = 0; k < 4; ++k) antennas += ((mask >> k) & 1) * sz.lane_ant();
    int layers = 1 + rng.below(std::min(sz.lay, antennas));
    double scale = 100.0 + 4000.0 * rng.uniform();
    DMat h = rayleigh(rng, sz.ant, sz.lay);
    for (auto& e : h) e *= scale;
    double rho = scale * scale * sz.ant * std::pow(10.0, -(rng.below(30)) / 10.0);
    double power = 0.5 + 4.0 * rng.uniform();
    DoubleFilter f = mmse_double(sz, h, mask, layers, rho);
    DMat p = rzf_double(sz, h, mask, layers, rho, power);
    const int mod = rng.below(4);
    const int iterations = 1 + rng.below(8);
    const double gamma = 0.5 + rng.uniform();
    DVec y = noise(rng, sz.ant, rho / sz.ant);
    for (int a = 0; a < sz.ant; ++a)
      for (int l = 0; l < layers; ++l) y[a] += h[a * sz.lay + l] * qam_point(mod, rng.below(1 << mod_bits(mod)));
    const AdmmDoubleFilter af = admm_filter_double(sz, h, mask, layers, rho);
    const AdmmDoubleResult ar = admm_double(sz, af, y, mod, iterations, gamma);
    std::printf("case %d ant %d lay %d mask %u layers %d rho %.17g power %.17g mod %d iter %d gamma %.17g\n", c,
                sz.ant, sz.lay, mask, layers, rho, power, mod, iterations, gamma);
    put_mat("h", h, sz.ant, sz.lay);
    put_mat("w", f.w, sz.lay, sz.ant);
    put_vec("gain", f.gain, layers);
    put_vec("sinr", f.sinr, layers);
    put_mat("p", p, sz.ant, sz.lay);
    put_mat("y", y, sz.ant, 1);
    put_mat("admm", ar.out, sz.lay, 1);
    put_vec("admm_sinr", af.sinr, layers);
  }
  // Fixed-point ADMM groups: matched filter, tile set and iterations, for a bit-exact check.
  for (int c = 0; c < cases / 4; ++c) {
    Sizes sz = c % 2 ? layout_sizes() : full_sizes();
    const int layers = 1 + rng.below(sz.lay);
    const double amp = 300.0 + 3000.0 * rng.uniform();
    const CMat h = mask_h(sz, quantize16(rayleigh(rng, sz.ant, sz.lay), amp), 0xF, layers);
    const uint32_t rho = static_cast<uint32_t>(amp * amp * sz.ant * std::pow(10.0, -(5 + rng.below(25)) / 10.0));
    const LdlOut l = ldl(sz, gram(sz, h, 0xF, layers, rho, 0), layers);
    FiltParams p;
    p.kind = KIND_ADMM;
    p.layers = layers;
    p.rho = rho;
    const Record rec = filt(sz, l, h, p);
    const Header hd = header_unpack(sz, rec.words[0]);
    const TileSet t = tile_set(sz, rec);
    const int mod = rng.below(4), iterations = 1 + rng.below(8);
    CVec y(sz.ant);
    for (auto& e : y) e = CInt{rng.below(20000) - 10000, rng.below(20000) - 10000};
    const CVec m = apply(sz, rec, y, layers);
    const AdmmTrace tr = admm_iterate(sz, t, m, hd.beta, mod, iterations);
    std::printf("fixed %d ant %d lay %d layers %d shift %d tshift %d beta %lld mod %d iter %d\n", c, sz.ant, sz.lay,
                layers, hd.shift, t.tshift, static_cast<long long>(hd.beta), mod, iterations);
    const CMat w = record_coefs(sz, rec);
    put_int("w", w);
    put_int("a", t.a);
    put_int("y", y);
    put_int("m", m);
    put_int("out", tr.out);
  }
  // Downlink vectors: 64 x 16 op on a ZF record, then the per-antenna gain.
  for (int c = 0; c < cases / 4; ++c) {
    Sizes sz = c % 2 ? layout_sizes() : full_sizes();
    TenantCfg cfg;
    cfg.bundle = BUN_2;
    cfg.zf_power = static_cast<uint32_t>(1u << (20 + rng.below(11)));
    cfg.zf_sigma2 = static_cast<uint32_t>(rng.next() >> 40);
    Desc est;
    est.type = JOB_EST;
    est.kind = KIND_ZF;
    est.nprb = 1;
    est.layers = 1 + rng.below(sz.lay);
    est.mask = 0xF;
    const Record rec =
        est_job(sz, est, cfg, {quantize16(rayleigh(rng, sz.ant, sz.lay), 300.0 + 3000.0 * rng.uniform())}).records[0];
    CVec sv(sz.lay);
    for (auto& e : sv) e = CInt{rng.below(65536) - 32768, rng.below(65536) - 32768};
    std::vector<uint32_t> gains(sz.ant);
    CVec g(sz.ant);
    for (int a = 0; a < sz.ant; ++a) {
      gains[a] = static_cast<uint32_t>(rng.next());
      g[a] = CInt{static_cast<int16_t>(gains[a] & 0xFFFFu), static_cast<int16_t>(gains[a] >> 16)};
    }
    const int layers = 1 + rng.below(sz.lay);
    const CVec z = dl_scale(sz, dl_apply(sz, rec, sv, layers), gains);
    std::printf("dl %d ant %d lay %d layers %d shift %d\n", c, sz.ant, sz.lay, layers,
                header_unpack(sz, rec.words[0]).shift);
    put_int("w", record_coefs(sz, rec));
    put_int("s", sv);
    put_int("g", g);
    put_int("z", z);
  }
  for (int mod = 0; mod < 4; ++mod) {
    int n = 1 << mod_bits(mod);
    DMat points(n);
    for (int label = 0; label < n; ++label) points[label] = qam_point(mod, label);
    std::printf("qam %d\n", mod);
    put_mat("points", points, n, 1);
  }
  std::printf("end\n");
  return 0;
}
