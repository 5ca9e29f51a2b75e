/* The software header at the formal size */
#define UTM_SMALL
#include "utm_regs_header.c"
