// Top-level test of the ports through resets dropped into busy traffic
#ifndef LM_TESTS_RESET_PORTS_H
#define LM_TESTS_RESET_PORTS_H

#include "env.h"

void test_reset_ports(Env &env);

#endif
