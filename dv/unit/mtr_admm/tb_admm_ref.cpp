#include "tb_admm_ref.h"

// The bit-accurate ADMM iteration of the model is called here once it is part of dv/model.
bool admm_reference(const AdmmRefBatch& batch, std::vector<mtr::CVec>& finals) {
  (void)batch;
  finals.clear();
  return false;
}
