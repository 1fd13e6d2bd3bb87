#include "Vmtc_top.h"
#include "tests.h"
#include "verilated.h"

int main(int argc, char** argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);

  Plusargs args;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.size() < 2 || arg[0] != '+' || arg.rfind("+verilator", 0) == 0) continue;
    auto equals = arg.find('=');
    if (equals == std::string::npos)
      args.values[arg.substr(1)] = "1";
    else
      args.values[arg.substr(1, equals - 1)] = arg.substr(equals + 1);
  }

  std::string name = args.str("test", "");
  auto& tests = TestRegistry::all();
  auto found = tests.find(name);
  if (found == tests.end()) {
    printf("unknown test '%s', known tests:\n", name.c_str());
    for (auto& [test, function] : tests) printf("  %s\n", test.c_str());
    return 2;
  }

  Bench bench(context.get(), args);
  printf("test %s seed %llu\n", name.c_str(), (unsigned long long)bench.seed);
  found->second(bench);
  if (context->gotError()) tb_fail("an assertion fired");
  printf("PASS %s after %llu cycles\n", name.c_str(), (unsigned long long)bench.cycle);
#if VM_COVERAGE
  context->coveragep()->write(context->coverageFilename());
#endif
  return 0;
}
