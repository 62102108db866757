# ----------------------------------------------------------------------------
# __init__.py: Ovalle-FRB transaction-level reference model
# ----------------------------------------------------------------------------
"""Reference model of Ovalle-FRB.

The integer path (plan, FDMT, front end, matched filter, peak finder,
clusterer, DMA) is bit-exact to the interface specification. The
sensitivity model in detect.py is float64.
"""
