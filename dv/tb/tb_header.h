// Software register header checks
#pragma once

#include "tb_env.h"

namespace tb {

class HeaderCheck {
 public:
  void registers(Env& env);
  void watch_records(Env& env);
  unsigned records = 0;
};

}  // namespace tb
