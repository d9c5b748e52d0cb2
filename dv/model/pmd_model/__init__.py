"""MIMO detector models"""
