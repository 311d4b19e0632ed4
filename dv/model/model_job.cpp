#include <algorithm>
#include <cstdio>

#include "mtr_model.h"

namespace mtr {

// EST JOB

Bank est_job(const Sizes& sz, const Desc& d, const TenantCfg& cfg, const std::vector<CMat>& h_groups,
             int bank_base) {
  return est_job_groups(sz, d, std::vector<TenantCfg>(std::max<size_t>(h_groups.size(), 1), cfg), h_groups,
                        bank_base);
}

Bank est_job_groups(const Sizes& sz, const Desc& d, const std::vector<TenantCfg>& group_cfg,
                    const std::vector<CMat>& h_groups, int bank_base) {
  const TenantCfg& cfg = group_cfg.at(0);
  Bank bank;
  bank.kind = d.kind;
  bank.layers = d.layers;
  bank.mask = d.mask;
  bank.bundle = cfg.bundle;
  bank.prb0 = d.prb0;
  bank.nprb = d.nprb;

  const int groups = job_groups(d, cfg);
  if (static_cast<int>(h_groups.size()) < groups || static_cast<int>(group_cfg.size()) < groups) {
    std::fprintf(stderr, "mtr model: est_job needs %d H groups and configurations, got %zu and %zu\n", groups,
                 h_groups.size(), group_cfg.size());
    std::abort();
  }

  const int side_base = groups * sz.rec_words();
  std::vector<int> slot_of(groups, -1);
  int slots = 0;

  std::vector<uint64_t> norm(sz.lay, 0);
  for (int g = 0; g < groups; ++g) {
    const TenantCfg& gc = group_cfg[g];
    // A ZF group is regularized by alpha in place of rho from the Gram stage on.
    const uint32_t rho = d.kind == KIND_ZF ? zf_alpha_fixed(d.layers, gc.zf_sigma2, gc.zf_power) : gc.rho;
    const GramOut go = gram(sz, h_groups[g], d.mask, d.layers, rho, gc.floor);
    for (int l = 0; l < sz.lay; ++l) norm[l] += go.norm[l];
    const LdlOut lo = ldl(sz, go, d.layers);

    FiltParams p;
    p.kind = d.kind;
    p.layers = d.layers;
    p.mask = d.mask;
    p.rho = gc.rho;
    p.auto_thr = gc.auto_thr;
    p.zf_power = gc.zf_power;
    p.auto_use_admm = d.kind == KIND_AUTO && filt_auto_choose(lo, gc.auto_thr, slots, gc.admm_budget);
    const bool admm = d.kind == KIND_ADMM || (d.kind == KIND_AUTO && p.auto_use_admm);
    if (admm) {
      slot_of[g] = d.kind == KIND_ADMM ? g : slots;
      ++slots;
      p.admm_slot = slot_of[g];
      p.side_addr = admm_side_addr(sz, bank_base, groups, slot_of[g]);
    }
    bank.admm.push_back(admm);

    Record rec = filt(sz, lo, mask_h(sz, h_groups[g], d.mask, d.layers), p);
    if (lo.floor_hit) ++bank.floored;
    bank.records.push_back(rec);
  }

  // BANK IMAGE
  bank.words.assign(bank_words(sz, d, cfg), Bits(sz.cmem_w()));
  for (int g = 0; g < groups; ++g) {
    const Record& rec = bank.records[g];
    for (int w = 0; w < sz.rec_words(); ++w) bank.words[g * sz.rec_words() + w] = rec.words[w];
    if (!rec.side.empty())
      for (int w = 0; w < side_words(sz); ++w) bank.words.at(side_base + slot_of[g] * side_words(sz) + w) = rec.side[w];
  }
  bank.rank = rank_users(sz, norm);
  return bank;
}

// UL JOB

UlResult ul_job(const Sizes& sz, const Desc& d, const TenantCfg& cfg, const Bank& bank,
                const std::vector<CVec>& y, int tenant, int status) {
  UlResult r;
  TenantCfg bank_cfg = cfg;
  bank_cfg.bundle = bank.bundle;
  const int g0 = bank.prb0 / bank_cfg.prbs_per_group();

  const std::vector<Batch> batches = job_batch_list(d, bank_cfg);
  for (size_t k = 0; k < batches.size(); ++k) {
    const Batch& b = batches[k];
    if (b.first_vec >= static_cast<int>(y.size())) break;
    const Record& rec = bank.records.at(b.group - g0);
    const Header h = header_unpack(sz, rec.words.at(0));
    const std::vector<DemapLayer> params = demap_params(sz, h, cfg.llr_scale);
    const bool admm = h.kind == KIND_ADMM;
    const TileSet tiles_of_group = admm ? tile_set(sz, rec) : TileSet{};
    for (int i = b.first_vec; i < b.first_vec + b.nvec && i < static_cast<int>(y.size()); ++i) {
      CVec x = apply(sz, rec, y[i], d.layers);
      if (admm) x = admm_iterate(sz, tiles_of_group, x, h.beta, d.mod, d.iter).out;
      r.llrs.push_back(demap_op(params, x, d.mod, d.layers));
      r.x.push_back(x);
    }
  }
  r.beats = pack_llrs(sz, tenant, r.llrs, status);
  r.completion = completion_entry(d.tag, status, JOB_UL, 0);
  return r;
}

}  // namespace mtr
