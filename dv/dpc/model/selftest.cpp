#include "dpc_model.h"
int main(){dpc::Model m(4);return 0;}
