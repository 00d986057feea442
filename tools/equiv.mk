# equivalence of a synthesized mutant with the original RTL, included by the Makefile

EQUIV_THREADS  ?= $(JOBS)
EQUIV_WALL     ?= 1200
EQUIV_TEMPLATE ?= tools/equiv.sh {folder} {module} {gold} {gate}
EQUIV_ENV      = SYNTH_LIBS="$(SYNTH_LIBS)" SYNTH_LEFS="$(SYNTH_LEFS)" EQUIV_THREADS="$(EQUIV_THREADS)" \
                 EQUIV_WALL="$(EQUIV_WALL)" EQUIV_TEMPLATE="$(EQUIV_TEMPLATE)" \
                 SYNTH_MEMORY_MAX_BITS="$(SYNTH_MEM_MAX_BITS)"
include tools/netlist.mk
