#pragma once

#ifdef MTR_COV_MODEL
#include <memory>

extern "C" void mtr_cov_write();

// Unit testbenches that hold the model in a unique_ptr and never call final() still write
// their coverage, from the deleter, while the model and its counters exist.
class MTR_COV_MODEL;
namespace std {
template <>
struct default_delete<MTR_COV_MODEL> {
  void operator()(MTR_COV_MODEL* model) const;
};
}  // namespace std
#endif
