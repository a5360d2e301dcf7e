"""Cooperstown-GNSS transaction-level reference model."""
