#define CAP 14
#include "bound_capped_int.S"
