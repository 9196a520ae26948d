# =============================================================================
# unit.mk : Receive block unit tests
# =============================================================================

UNIT_TESTS += rx rx_contract

# Every scenario, contract breaks included
UNIT_rx_TOP           := tb_nwl_rx
UNIT_rx_SRC           := rtl/nwl_pkg.sv rtl/macro/fakeregfile_32x46.sv rtl/nwl_ram_tp.sv rtl/nwl_wfifo.sv rtl/nwl_rx_capture.sv rtl/nwl_rx.sv \
                         rtl/nwl_rx_contract.sv dv/unit/nwl_tb_unit_pkg.sv dv/unit/rx/tb_nwl_rx.sv
UNIT_rx_ARGS          := +seed=1 +nwl_contract_break

# Contract traffic only, with the FIFO no-drop assertion live
UNIT_rx_contract_TOP  := tb_nwl_rx
UNIT_rx_contract_SRC  := $(UNIT_rx_SRC)
UNIT_rx_contract_ARGS := +seed=2 +contract_only
