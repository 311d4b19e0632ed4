#pragma once

#include <vector>

#include "tb_env.h"

namespace tb {

struct TestCase {
  const char* name;
  void (*run)(Env& env);
};

const std::vector<TestCase>& all_tests();
const std::vector<TestCase>& multi_tests();
const std::vector<TestCase>& review_tests();
const std::vector<TestCase>& downlink_tests();
const std::vector<TestCase>& cov_tests();
const std::vector<TestCase>& cfg_tests();
const std::vector<TestCase>& sched_tests();
const TestCase* find_test(const std::string& name);
const std::vector<TestCase>& arb_tests();
const std::vector<TestCase>& drain_tests();
const std::vector<TestCase>& ring_tests();
const std::vector<TestCase>& cost_tests();
const std::vector<TestCase>& end_tests();
const std::vector<TestCase>& reset_tests();
const std::vector<TestCase>& shadow_tests();
const std::vector<TestCase>& interval_tests();
const std::vector<TestCase>& interval_mix_tests();

}  // namespace tb
