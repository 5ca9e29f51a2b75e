// Lint waivers of the shipped RTL under slang, each with its reason
