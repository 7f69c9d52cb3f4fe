// Cover points of the coverage plan, bound into the units
