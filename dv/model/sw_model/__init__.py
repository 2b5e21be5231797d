"""Bit-true model and channel generator of Stanwood-PRML."""
