"""Bit-exact transaction model of Llanfyllin-GNSS."""
