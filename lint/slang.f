-Wextra
// Width casts in the parameterized wrappers are no-ops at some sizes only.
-Wno-useless-cast
