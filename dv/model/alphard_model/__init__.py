"""Alphard-PHY reference model."""
