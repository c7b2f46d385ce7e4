#include <cstdlib>

// Zero runs the unchanged design.
extern "C" int udc_mutant_select() {
  const char* value = std::getenv("UDC_MUTANT");
  return value ? std::atoi(value) : 0;
}
