/* The testbench calls the model's metric rule, fk_dm_metric, from here. */
#include "fk_dm_model.c"
