// Runs one top-level test: al_tb +test=<name> [+seed=<n>] [verilator options]
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "tb_env.h"

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 7;
  bool list = false;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
    if (!strcmp(argv[i], "+list")) list = true;
  }
  const auto& table = tb::test_table();
  if (list) {
    for (const auto& [name, fn] : table) printf("%s\n", name.c_str());
    return 0;
  }
  auto it = table.find(test);
  if (it == table.end()) {
    printf("FAIL %s: no such test\n", test.c_str());
    return 2;
  }
  printf("test %s seed %llu\n", test.c_str(), static_cast<unsigned long long>(seed));
  tb::Env env(test, seed, argc, argv);
  it->second(env);
  if (env.errors) {
    printf("FAIL %s (%d errors)\n", test.c_str(), env.errors);
    return 1;
  }
  printf("PASS %s\n", test.c_str());
  return 0;
}
