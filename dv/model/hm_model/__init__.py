"""Haramosh-OFDMRX transaction model and testbench signal models."""
