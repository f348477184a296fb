// Top-level testbench

#include <cstdio>
#include <memory>
#include <string>

#include "case_runner.h"
#include "test_case.h"

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);

  // Pick the case and the scene folder, copying each match before the next call reuses its buffer
  const std::string case_arg = context->commandArgsPlusMatch("case=");
  const std::string scenes_arg = context->commandArgsPlusMatch("scenes=");
  const std::string case_name = case_arg.empty() ? "" : case_arg.substr(6);
  const std::string scene_dir = scenes_arg.empty() ? "" : scenes_arg.substr(8);
  top_tb::CaseSpec spec;
  if (!top_tb::find_case(case_name, &spec)) {
    std::printf("known cases:");
    for (const std::string &known : top_tb::case_names()) std::printf(" %s", known.c_str());
    std::printf("\nFAIL top: unknown case '%s', give +case=NAME\n", case_name.c_str());
    return 1;
  }
  if (scene_dir.empty()) {
    std::printf("FAIL %s: no scene folder, give +scenes=DIR\n", spec.name.c_str());
    return 1;
  }

  hr_unit::Checker checker(spec.name, spec.cycle_limit);
  checker.progress("seed %llu, watchdog %llu cycles, scenes from %s", static_cast<unsigned long long>(spec.seed),
                   static_cast<unsigned long long>(spec.cycle_limit), scene_dir.c_str());
  if (spec.control) return spec.control(spec, scene_dir, checker, context.get());
  top_tb::CaseRunner runner(spec, scene_dir, checker, context.get());
  return runner.run();
}
