#define RESERVE 0
#include "bound_int_alu.S"
