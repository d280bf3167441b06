#!/usr/bin/env bash
# Verilator for mutant copies

# Turn the data-flow optimization off after every other option, because an -O level later
# on the command line would turn it back on
exec "$@" -fno-dfg
