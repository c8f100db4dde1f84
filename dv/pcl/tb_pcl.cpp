// Runs one al_pcl test: pcl_tb +test=<name> [+seed=<n>] [verilator options], or the name alone
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "pcl_env.h"

int main(int argc, char** argv) {
  std::string test;
  uint64_t seed = 7;
  bool list = false;
  for (int i = 1; i < argc; i++) {
    if (!strncmp(argv[i], "+test=", 6)) test = argv[i] + 6;
    else if (!strncmp(argv[i], "+seed=", 6)) seed = strtoull(argv[i] + 6, nullptr, 0);
    else if (!strcmp(argv[i], "+list")) list = true;
    else if (argv[i][0] != '+' && argv[i][0] != '-') test = argv[i];
  }
  const auto& table = pcl::test_table();
  if (list) {
    for (const auto& entry : table) printf("%s\n", entry.first.c_str());
    return 0;
  }
  auto it = table.find(test);
  if (it == table.end()) {
    printf("FAIL %s: no such test\n", test.c_str());
    return 2;
  }
  printf("test %s seed %llu\n", test.c_str(), static_cast<unsigned long long>(seed));
  pcl::Env env(test, seed, argc, argv);
  it->second(env);
  printf("%llu cycles, %llu packets sent, %llu forwarded, %llu dropped\n", static_cast<unsigned long long>(env.cycle),
         static_cast<unsigned long long>(env.sent()), static_cast<unsigned long long>(env.forwarded()),
         static_cast<unsigned long long>(env.dropped()));
  if (env.errors) {
    printf("FAIL %s (%d errors)\n", test.c_str(), env.errors);
    return 1;
  }
  printf("PASS %s\n", test.c_str());
  return 0;
}
