#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_tests.h"

int main(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  std::string name;
  uint64_t seed = 1;
  for (int k = 1; k < argc; ++k) {
    if (std::strncmp(argv[k], "+test=", 6) == 0) name = argv[k] + 6;
    if (std::strncmp(argv[k], "+seed=", 6) == 0) seed = std::strtoull(argv[k] + 6, nullptr, 10);
  }
  const tb::TestCase* test = tb::find_test(name);
  if (!test) {
    std::printf("FAIL %s: no such test, known tests:", name.empty() ? "(none)" : name.c_str());
    for (const tb::TestCase& t : tb::all_tests()) std::printf(" %s", t.name);
    std::printf("\n");
    return 2;
  }
  std::printf("test %s seed %llu\n", test->name, (unsigned long long)seed);
  tb::Env env(argc, argv, test->name, seed);
  for (int k = 1; k < argc; ++k) {
    if (std::strncmp(argv[k], "+tenant=", 8) == 0) env.default_tenant = std::atoi(argv[k] + 8) & 3;
  }
  test->run(env);
  return env.finish();
}
